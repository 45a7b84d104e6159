Color-flow processor datapath
=============================

The color-flow processor stores each ensemble of firings in one of two
buffers, reads it back gate by gate, removes clutter with a matrix filter
along slow time, forms the lag-zero and lag-one autocorrelations, sums them
over a short axial window and turns the sums into velocity, power and
variance. This document fixes the units, the structs that pass between
them (``rtl/cf/kdb_cf_pkg.sv``) and every rounding, table and iteration of
the arithmetic, so that the model in ``dv/cf/model`` reproduces every output
bit. What is seen at the ports and registers is specified in
:doc:`cf_interface`.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Job
   * - ``kdb_cf_regs``
     - APB4 register file, settings, filter pages and their use counts,
       flags, counters, ``irq``
   * - ``kdb_cf_ingest``
     - Input stream, firing, slot and gate counting, line shape rules, write
       addresses, buffer states and handover, hold-off
   * - ``kdb_cf_ens_mem``
     - Two buffers of ``capacity`` beats on single-port macros
   * - ``kdb_cf_clutter``
     - Buffer reader with credits, filter lanes, y stream
   * - ``kdb_cf_autocorr``
     - R0 and R1 per gate, axial window, line tails
   * - ``kdb_cf_estimate``
     - Normalization, CORDIC, log2 and exp2, flags, output word
   * - ``kdb_cf_out``
     - Output FIFO, credit return, AXI4-Stream master
   * - ``kdb_cf``
     - Reset synchronizer and the wiring of the units

Every unit takes its request and response structs as type parameters with
the package's structs as defaults, and the top takes the configuration
struct ``kdb_cf_cfg_t``. The product configuration is ``capacity`` 16,384
beats, ``macro_words`` 2,048, ``lanes`` 16 and ``fifo_depth`` 64.

Interfaces between units
------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Struct
     - From, to
     - Meaning
   * - ``kdb_cf_settings_t``
     - regs to ingest
     - ``run``, ``hold`` and the current ensemble settings, including the
       page select and the power threshold
   * - ``kdb_cf_wr_req_t``
     - ingest to memory
     - One write of one beat to buffer ``buffer`` at ``addr``
   * - ``kdb_cf_full_t``
     - ingest to clutter
     - The oldest full buffer, its settings and its slot fault bits, valid
       until taken
   * - ``kdb_cf_read_ctl_t``
     - clutter to ingest
     - ``take`` moves the offered buffer from full to reading in the same
       cycle. ``release_buffer`` is asserted in the cycle of the last read
       request of the buffer being read, which is free from the next cycle
   * - ``kdb_cf_rd_req_t``, ``kdb_cf_rd_rsp_t``
     - clutter to memory and back
     - One read a cycle, data ``MEM_READ_LATENCY`` (2) cycles after the
       request, with ``valid``
   * - ``kdb_cf_coef_req_t``, ``kdb_cf_coef_rsp_t``
     - clutter to regs and back
     - Column ``column`` of page ``page``, rows 0 to 15, one cycle after the
       request
   * - ``kdb_cf_page_evt_t``
     - ingest and clutter to regs
     - ``claim`` at the first written beat of an ensemble. ``release_page``
       from the clutter filter in the cycle its lanes take the last column
       of an ensemble's last gate, and from the ingest when it discards an
       ensemble that has claimed its page
   * - ``kdb_cf_y_t``
     - clutter to autocorr
     - One filtered value y_m a cycle at most, rows 0 to M−1 of a gate in
       order, with the gate's tag
   * - ``kdb_cf_corr_t``
     - autocorr to estimate
     - Windowed R0 and R1 of one gate, its window gate count c_g and tag
   * - ``kdb_cf_est_t``
     - estimate to out
     - One output beat with its ``tid``, ``tuser`` and ``tlast`` meaning
   * - ``credit_return``
     - out to clutter
     - One pulse for every beat that leaves the FIFO
   * - ``kdb_cf_events_t``, ``kdb_cf_status_t``
     - units to regs
     - Event pulses for flags and counters, state for ``STATUS``

The tag of a gate (``kdb_cf_tag_t``) holds its slot, whether it is the
first or last gate of its line and of its ensemble, the slot's fault bit,
and the ensemble's M, W and power threshold, so every stage after the
reader works from the tag alone.

Ensemble memory
---------------

Each buffer holds ``capacity`` beats of 32 bits on ``capacity / macro_words``
macros of ``macro_words`` words, through ``kdb_ram_sp``. The beat of slot s,
gate g and round n lies at address a = (s·D + g)·N + n. Address bits above
log2(``macro_words``) pick the macro. A macro is enabled only for the one
request that addresses it, and the ingest and the reader never address the
same buffer in one cycle (an assertion checks it). Read data returns two
cycles after the request: the macro's own cycle and one register after the
macro select.

Ingest
------

The ingest counts firings. Firing f of an ensemble has round n = f div L
and line position l = f mod L, and each beam b of it writes slot
s = l·B + b. The write address of gate g of that line is
(s·D + g)·N + n. The ingest keeps one pointer per beam and adds N after
every written beat. The start pointer of beam b in firing (n, l) is
(l·B + b)·D·N + n, formed by adds from D·N, which is computed once when an
ensemble starts.

An accepted beat is registered, classified in the next cycle and written
in the second cycle after it is accepted. A skid register behind the input
register keeps a beat that cannot be taken at once, so a beat accepted
while the one before it waits is not lost. Zero fill writes one beat a
cycle with ``s_axis_tready`` low, and the waiting beats stay queued. The
slot fault bits of a buffer are final when the buffer becomes full and go
to the reader with it.

The first written beat of an ensemble samples the settings and claims the
page. When it finds no free buffer the ingest holds ``s_axis_tready`` low
with the beat queued, for at most HOLD cycles, then accepts and discards
every beat of that ensemble while still counting its firings. HOLD = 0
discards at once.

Clutter filter and reader
-------------------------

The reader takes the offered full buffer when it is idle and walks it from
address 0 upward, one read a cycle. It reads a gate's N beats in N
consecutive cycles, and starts a gate only while it holds a credit. It
starts with ``fifo_depth`` credits, spends one for each gate and gets one
back with each ``credit_return``. After the last gate of each line (gate
D−1 of a slot) it leaves ⌈(W−1)/2⌉ gate slots of N cycles each without a
read, so the window unit can emit the line's tail. It releases the buffer
in the cycle of its last read request.

Each beat x_n = (I, Q) is broadcast to M lanes. Lane m forms
acc_m = Σ_{n=0}^{N−1} H[m][n]·x_n for I and Q alike, exact in
``LANE_ACC_W`` bits, with H signed Q2.14 from column n of the ensemble's
page. The result is rounded half up to six fraction bits,
y_m = (acc_m + 2^7) >> 8 (arithmetic shift), 28 bits, which never
saturates because \|H\| < 2 and N ≤ 16. The M results of a gate move to a
holding register after its N-th beat and leave one a cycle, y_0 first,
while the lanes take the next gate.

Autocorrelation and window
--------------------------

For each gate, with y_m = (a_m, b_m):

* R0 = Σ_{m=0}^{M−1} (a_m² + b_m²),
* R1 = Σ_{m=1}^{M−1} y_m·conj(y_{m−1}), so
  Re R1 = Σ (a_m·a_{m−1} + b_m·b_{m−1}) and
  Im R1 = Σ (b_m·a_{m−1} − a_m·b_{m−1}).

The sums are exact. The products of 28-bit values are built from registered
limbs. Then, for gate g of a line, the window sums run over gates
g − ⌊(W−1)/2⌋ to g + ⌈(W−1)/2⌉ clipped to 0..D−1 of the same slot, and
c_g is the number of gates in the clipped window (1 to W). R0 is below 2^61
and each part of R1 below 2^61 in magnitude, so the 64-bit sums never wrap.
The sums of gate g leave when the per-gate sums of gate
g + ⌈(W−1)/2⌉ are formed, or, for the last ⌈(W−1)/2⌉ gates of a line, one
gate slot after another in the gate slots the reader leaves free.

Estimator
---------

The estimator takes one gate a cycle. All values below are integers, ``>>``
is an arithmetic shift right (floor) and LOG2 is the function defined last.

Zero rule
  When R0 = 0, the gate reads velocity 0, power 0 and variance 0 with the
  zero flag set.

Normalization
  Let p be the position of the leading one of \|Re R1\| OR \|Im R1\| (bit
  by bit). If R1 = 0 the gate reads velocity 0 and variance 65,535, and the
  rest of this section and the CORDIC are skipped. For p ≥ 29, x_0 = Re R1
  >> (p − 29) and y_0 = Im R1 >> (p − 29). For p < 29 both are shifted left
  by 29 − p. Both then fit in 31 bits signed.

CORDIC
  The angle z has 20 bits, taken modulo 2^20, in units of π/2^19. If
  x_0 < 0, then x = −x_0, y = −y_0 and z = 2^19. Otherwise x = x_0,
  y = y_0 and z = 0. Sixteen iterations i = 0..15 follow, one a pipeline
  stage, in ``CORDIC_W`` (34) bits: with d = +1 when y ≥ 0 and −1
  otherwise, x ← x + d·(y >> i), y ← y − d·(x >> i), z ← z + d·A_i, all
  from the values before the iteration. A_i = round(atan(2^−i)·2^19/π):
  131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81,
  41, 20, 10, 5.

Velocity
  velocity = ((z + 8) mod 2^20) >> 4, read as a 16-bit two's complement
  value. An angle of π reads −32,768.

LOG2
  For an integer v ≥ 1 of up to 64 bits, let q be the position of its
  leading one and f the 16 bits below it (zero-filled when q < 16). With
  j = f >> 10 and r = f mod 1024, LOG2(v) = q·2^16 + T[j] +
  (((T[j+1] − T[j])·r + 512) >> 10), with
  T[j] = round(log2(1 + j/64)·2^16) for j = 0..64 (T[0] = 0,
  T[64] = 65,536). The result is unsigned Q6.16.

Power
  P = LOG2(R0) − LOG2(M·c_g) − 12·2^16, signed. The power field is 0 when
  P ≤ 0 and otherwise min(65,535, (P + 32) >> 6), unsigned Q6.10. The term
  12 takes out the twelve fraction bits of \|y\|², so power is
  log2 of the mean \|y\|² in input LSB².

Variance
  With x the CORDIC's final x (positive),
  L1 = LOG2(x) + (p − 29)·2^16 − 47,162, where 47,162 =
  round(log2(K)·2^16) and K = Π_{i=0}^{15} √(1 + 2^{−2i}). Then
  d = L1 − LOG2(M − 1) − LOG2(R0) + LOG2(M), signed. If d ≥ 0 the
  variance is 0. If d < −17·2^16 it is 65,535. Otherwise let
  e = d >> 16 (from −17 to −1) and u = d − e·2^16 (0 to 65,535),
  j = u >> 10, r = u mod 1024, E = X[j] + (((X[j+1] − X[j])·r + 512)
  >> 10) with X[j] = round(2^(j/64)·2^16) for j = 0..64, and
  ratio = (E + 2^(−e−1)) >> (−e). The variance is
  min(65,535, max(0, 65,536 − ratio)), unsigned Q0.16.

Flags
  zero when R0 = 0, below when the power field is below the ensemble's
  threshold (unsigned), fault when the slot's fault bit is set.

Output
------

The output word is ``kdb_cf_out_word_t``: velocity in bits 15:0, power in
31:16, variance in 47:32, zero in bit 48, below in bit 49, fault in bit 50,
and zeros above. The FIFO holds ``fifo_depth`` beats. ``tid`` is the slot,
``tuser[0]`` marks gate 0 of a slot, ``tuser[1]`` the first beat of an
ensemble and ``tlast`` gate D−1 of a slot.
