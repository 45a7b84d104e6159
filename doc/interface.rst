Kigoma-DBF interface specification
==================================

A Kigoma-DBF slice takes 64 channels of 14-bit echo samples and forms up to
four receive beams with 1/16-sample dynamic focusing, dynamic aperture, window
apodization and dual-apodization coherence weighting. It delivers I/Q baseband
on AXI4-Stream. Four slices are chained through a 64-bit cascade of partial
sums to form a 256-channel beamformer, and only the terminal slice runs
coherence weighting and baseband. This document specifies what you see at the
ports and registers, and the arithmetic of every step, so that you can predict
every output bit from the register values and the input samples.

The build has two configurations of the same RTL. The product slice has 64
channels and 4 beams. The layout slice has 16 channels and 2 beams. Wherever
this document says 64 channels or 4 beams, read the configured counts.

Clock and reset
---------------

The slice has one clock (``clk``, 400 MHz) and one asynchronous active-low
reset (``rst_n``). Every input is synchronous to ``clk``. ``rst_n`` reaches
the slice through a two-stage synchronizer in both directions, so every
register and every output of the slice changes only at a rising edge of
``clk``, and the clock must run for a reset to act. With ``rst_n`` first
sampled low at edge a, the inputs sampled at edge a are the last that the
slice acts on, and the slice is in reset from edge a + 1. With ``rst_n``
first sampled high at edge r, the inputs sampled at edge r + 2 are the first
that the slice acts on, so the cycle that ends at edge r + 2 is the first
cycle after reset. A low pulse of ``rst_n`` that no rising edge samples has
no effect, and after power-up the outputs are undefined until edge a + 1.
While the slice is in reset, from edge a + 1 up to edge r + 2:

* ``s_apb_pready``, ``m_axis_tvalid``, ``cascade_out_valid`` and ``irq`` are
  low, so no APB access completes and no beat is offered,
* ``sample_en`` and ``trigger`` are ignored.

A transfer that completes at edge a + 1 is the last one before the reset. A
beat offered there was registered at edge a and counts as sent, and an APB
access there completes, but its write has no effect. The stream's payload
(``m_axis_tdata``, ``m_axis_tid``, ``m_axis_tuser`` and ``m_axis_tlast``) is
undefined while ``m_axis_tvalid`` is low, in reset as at other times.

Reset empties the descriptor queue and the line table, clears every flag and
counter and returns every register and table to its reset value. The content
of the sample ring is not cleared. It is never read before it is written,
because a line reads only samples that arrived after its own trigger.

A slice has only this one reset. In a four-slice chain, resetting one slice
alone empties its queue and line table while the others continue. Its
cascade output is then not valid, so downstream slices treat its contribution
as zero and mark the affected lines (see `Cascade`_), until the host gives the
reset slice descriptors again. A reset inside a period ends the slice's beats
at edge a + 1, so the beats registered up to edge a are sent. The next slice
down then keeps the upstream words of the beats that arrived before the
reset, adds zero in place of the upstream from the first
beat with the valid low to the end of the period, and marks that period.
Because lines are matched by the line number
that the host writes into each descriptor, the next line that every slice
commits with the same number is summed in full again.

The lines that the reset slice held are lost in that slice only. The other
slices run them to their end, so each of them reaches the terminal output
with all its beats and the mark, and without the sums of the reset slice and
of the slices above it from the first beat that the reset slice had not sent
when its reset was asserted. A
reset of the terminal slice empties its output FIFO instead, so the line it
was delivering gets no further beat and no ``tlast``. Before the line that is
to be summed in full, the host must rewrite the reset slice's tables and
``HOLDOFF`` as well as its descriptors.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``position``
     - in
     - 2
     - Strap, position in the chain (0 is the head)
   * - ``terminal``
     - in
     - 1
     - Strap, 1 for the slice that runs coherence and baseband
   * - ``sample_en``
     - in
     - 1
     - One sample per channel is present on ``sample_data``
   * - ``sample_data``
     - in
     - 64 x 14
     - Signed samples, channel c in bits ``14c+13:14c``
   * - ``trigger``
     - in
     - 1
     - Line trigger from the transmit sequencer, one cycle
   * - ``cascade_in_valid``, ``_data``, ``_tag``, ``_first``, ``_mark``
     - in
     - 1, 64, 8, 1, 1
     - Upstream partial sums and their sideband
   * - ``cascade_out_valid``, ``_data``, ``_tag``, ``_first``, ``_mark``
     - out
     - 1, 64, 8, 1, 1
     - Partial sums to the downstream slice
   * - ``s_apb_psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``,
       ``pstrb``, ``pprot``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - APB4 request
   * - ``s_apb_prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``m_axis_tvalid``, ``tdata``, ``tid``, ``tuser``, ``tlast``
     - out
     - 1, 32, 2, 2, 1
     - I/Q output stream
   * - ``m_axis_tready``
     - in
     - 1
     - Output stream ready
   * - ``irq``
     - out
     - 1
     - Any enabled sticky flag is set

Sample periods
--------------

Each ``sample_en`` starts a sample period. An enable less than eight cycles
after the previous accepted enable is an error. Its sample is not written,
the ``spacing`` flag is set and every line in flight is marked. Every
accepted enable writes the 64 samples into the sample ring. The ring address
of a sample is the count of accepted enables since reset, modulo 1,024.

The slice does the beamforming work of one output sample per beam in each
period. If enables stop, the output stops too, so the ADC transport is
expected to deliver enables continuously.

Lines
-----

Descriptors and the queue
~~~~~~~~~~~~~~~~~~~~~~~~~

The host writes a line's parameters into the descriptor staging registers and
writes ``DESC_PUSH``. The push checks every field against the ranges in the
register map and fails with ``pslverr`` if a field is out of range or the
two-entry queue is full. A failed push changes nothing. The staging registers
keep their values after a push, so only the fields that change need
rewriting. Writing 1 to ``CTRL.flush`` discards every queued descriptor.

Trigger and commit
~~~~~~~~~~~~~~~~~~

Line sample 0 of a new line is the first accepted sample enable in or after
the cycle of its trigger. A trigger does two things, in this order.

1. It closes the sample range of the running line, which is the newest
   committed line that has not been closed. The closed line owns the samples
   from its own sample 0 up to, not including, the new sample 0. If that line
   had acquired fewer samples than its depth, it is aborted (flag ``abort``,
   counter ``LINES_ABORTED``). An aborted line that acquired at least 256
   samples is truncated: its depth becomes the number of samples it acquired
   and it is marked. An aborted line that acquired fewer than 256 samples is
   dropped whole, and its context set passes to the new line.
2. It commits the head of the queue as a new line, if the queue holds a
   descriptor and the line table has a free entry. With an empty queue, the
   ``trig_empty`` flag is set. With a full line table, the ``trig_full`` flag
   is set and the descriptor stays queued. In both cases ``TRIG_IGNORED``
   counts the trigger.

Step 1 happens even when step 2 starts no line, so echoes of a new transmit
never reach the running line.

Hold-off and output timing
~~~~~~~~~~~~~~~~~~~~~~~~~~

The hold-off L (register ``HOLDOFF``, 256 to 1,014 samples, 512 at reset) is
a static probe setting. The host sets it to the largest delay of the probe
over its imaging modes. Output sample n of a line is computed in the period of
its line sample n + L. A line has N output samples, where N is its depth (or
the truncated depth), and its output periods are those of line samples L to
N − 1 + L. Lines produce output strictly in order. Because a line never
starts output before the previous one has finished, and back-to-back lines
(each trigger exactly N samples after the previous one) produce output in
consecutive periods, there is no dead time between them. A truncated line
ends its output exactly where the next line's output begins.

A dropped line produces no output samples. In the period of its line sample
L it produces one termination beat per active beam (see `Output stream`_),
unless it acquired no sample at all (see `Requests that meet`_).

The line table
~~~~~~~~~~~~~~

Committed lines wait in an eight-entry line table until they have finished
output and drained. An entry is freed 64 periods after its line's last output
period. The table holds every line that can be in flight for back-to-back
lines of the minimum depth at the largest hold-off.

Context setup
~~~~~~~~~~~~~

For every line the slice computes 256 context constants (one per channel and
beam) from the descriptor and the element table. A line's setup starts when
the line is committed and a context set is free. There are two sets. A line
holds its set from the start of its setup until its last output period. The
duration of the last completed setup is readable in ``SETUP_CYCLES``, as the
number of cycles from the cycle in which the setup starts to the cycle in
which its last context is written, and is under 700 cycles. If a line's setup has not finished at its first output
period, the line is dropped (flag ``setup_late``). A setup in progress for a
line that is dropped is abandoned and restarts for the line that takes its set.

Errors
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 45 15

   * - Case
     - What happens
     - Flag
   * - Trigger with an empty queue
     - Running line closed (and aborted if short of its depth), no line
       starts
     - ``trig_empty``
   * - Trigger with the line table full
     - Running line closed (and aborted if short of its depth), no line
       starts, descriptor stays queued
     - ``trig_full``
   * - Trigger before the running line acquired its depth
     - Running line truncated and marked, or dropped whole under 256
       samples, new line starts if it can
     - ``abort``
   * - Upstream cascade disagrees, or its valid drops inside a period
     - Upstream treated as zero for the period, or from the dropped beat
       on, line marked
     - ``cascade``
   * - Setup not finished at a line's first output
     - Line dropped, termination beats only
     - ``setup_late``
   * - Sample enables closer than eight cycles
     - Sample not written, lines in flight marked
     - ``spacing``
   * - Read position outside the buffer window
     - Context clamped and inactive
     - ``clamp`` if it was otherwise active
   * - A narrowing saturates
     - Value saturated
     - ``saturate``
   * - Output FIFO full
     - Rest of the line dropped, terminations owed, line marked
     - ``fifo_full``
   * - A line starts at the output while terminations are owed
     - Line dropped whole at the output, ``LINES_DROPPED`` counts it
     - ``line_drop``
   * - Bad push, full queue, table in use, unmapped address, partial write,
       ``HOLDOFF`` out of range
     - ``pslverr``, nothing changes
     - none

Every flag is sticky and cleared by writing 1 to its bit in ``FLAGS``.
``irq`` is a register output. It is high in the cycle after any flag whose
``IRQ_MASK`` bit is 1 is set, and low in the cycle after no such flag is
set. A trigger in cycle t changes ``STATUS.queue_count`` for a read whose
first access cycle is t + 1, and its flags, counters and line table changes
(``STATUS.lines``, the in-use bits and the table holds) together from
t + 2. The event counters (``LINES_DONE`` to ``LINES_DROPPED``) stop
at 2^32 − 1 and do not wrap.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - Push and trigger in one cycle
     - The trigger commits the queue head as it was before the push. The push
       is judged against the queue count before the trigger, so it fails on a
       full queue even though the trigger frees an entry.
   * - Flush and trigger in one cycle
     - The trigger commits the head first, then the flush empties the queue.
   * - Trigger and sample enable in one cycle
     - That sample is line sample 0 of the new line and is not owned by the
       line that the trigger closes.
   * - Trigger and a rejected sample enable in one cycle
     - The line that the trigger closes is marked. The line that it commits
       is not, because its line sample 0 is a later enable.
   * - Two triggers with no accepted enable between them
     - The second aborts the line of the first, which has acquired nothing.
       That line is removed at once. It sets ``abort`` and counts in
       ``LINES_ABORTED``, but it has no turn and writes no beat, because
       its turn would fall in the period of the new line's output 0.
   * - Table write and a push or commit of a line using that table
     - A write completes only if no queued or in-flight line uses the table
       in that cycle. A push in the same cycle as a table write that it would
       hold does not fail for that reason, and the write succeeds. The push
       then holds the table.
   * - Table or ``HOLDOFF`` write in the cycle in which a trigger removes
       its last holder (a line that acquired nothing)
     - The write is judged on the holders before the trigger, so it fails,
       and so does a write one cycle later. A write two cycles later
       completes.
   * - Table or ``HOLDOFF`` write in the cycle in which a line table entry is
       freed
     - The entry is freed two cycles after the accepted sample enable that
       starts the 64th period after the line's last output period, which is
       the enable of line sample N + L + 63 (L + 64 for a dropped line).
       With that enable high in cycle s, a write whose ``pready`` is high in
       cycle s + 2 is judged on the holders before the free, so it fails if
       the freed line was the table's last holder. A write in cycle s + 3
       completes.
   * - Flag set and write-one-to-clear in one cycle
     - The flag stays set.
   * - Counter increment in the cycle of a read
     - The read returns the value before the increment.

Tables in use
~~~~~~~~~~~~~

A queued or in-flight line holds the tables it uses from its push until its
line table entry is freed. The element table, the interpolation coefficients
and ``HOLDOFF`` are held by every such line. Window bank b is held by a line
whose ``win_bank`` is b, and FIR bank b by a line whose ``fir_bank`` is b. A
write to a held table or register fails with ``pslverr``. Reads always
succeed. ``STATUS`` shows what is held.

APB4
----

The register file is an APB4 completer on ``clk`` with a 12-bit byte address.
Every access takes exactly one wait state: ``pready`` is low in the first
cycle of the access phase and high in the second, together with ``prdata``
and ``pslverr``. A write takes effect in the cycle ``pready`` is high. A
read returns the value that the register held in the first cycle of the
access phase. A write with ``pstrb`` other than 4'b1111 fails. ``pprot`` is
ignored. An access to an unmapped address fails, and an address whose bits
1:0 are not zero is unmapped. A write to ``HOLDOFF`` fails unless its whole
32-bit value is 256 to 1,014. A write to a read-only register fails. A read
of a write-only register returns 0. A failed access changes nothing.

The register map, with every field, reset value and range, is in
:doc:`registers`, which is generated with the C header and the Python
register map from one source.

Geometry
--------

Units
~~~~~

The host describes geometry in millimetres. The element table holds each
element's position (x along the array, z into the body) and outward unit
normal. Each descriptor holds, per beam, the origin O_b, the direction
u_b = (sin θ_b, cos θ_b), the start offset t_b in 1/16 samples and the scale
s = fs/c in samples per millimetre. The host computes sines, cosines, s and
every reciprocal.

Distances in the delay arithmetic are in samples of path length (c/fs). For
output n the focal point is F_b(n) = O_b + (n/2) u_b, and the read position
of element j for beam b is

  τ_jb(n) = t_b/16 + n/2 + d_jb(n),  d_jb(n) = |F_b(n) − e_j|.

Formats are two's complement. Qm.f means m integer bits including the sign
for signed values, and f fraction bits. Two rounding notations are used.
In the table of context constants, ``rnd16(v)`` is the exact value v rounded
half up to 16 fraction bits, so for a product of two operands with f1 and f2
fraction bits it is a right shift of the integer product by f1 + f2 − 16
(33 for dx and dz, 30 for a, l and α, 16 for c, 44 for β). Everywhere else,
``rnd(v, f)`` is the integer v shifted right by f with round half up,
``floor((v + 2^(f−1)) / 2^f)``, and v itself for f = 0. Shifts of signed
values are arithmetic. ``satN`` saturates to an N-bit signed value.

Context constants
~~~~~~~~~~~~~~~~~

For every element j (global element index g = channels·position + j, which is 64·position + j in the product) and beam b,
setup computes, with the element table entry (x_j, z_j, nx_j, nz_j) and the
beam fields:

.. list-table::
   :header-rows: 1
   :widths: 15 55 30

   * - Constant
     - Definition
     - Format
   * - dx, dz
     - ``rnd16((O_b − e_j)·s)`` per component, from the exact difference in
       Q8.23 mm and s in Q6.26
     - signed, 16 fraction bits
   * - a
     - ``rnd16(dx·sin θ_b + dz·cos θ_b)`` with sin and cos in Q1.30
     - signed, 16 fraction bits
   * - c
     - ``rnd16(dx² + dz²)``
     - unsigned, 16 fraction bits
   * - l
     - ``rnd16(dz·sin θ_b − dx·cos θ_b)``, the lateral offset of the
       element from the beam axis
     - signed, 16 fraction bits
   * - α
     - ``rnd16(dx·nx_j + dz·nz_j)``
     - signed, 16 fraction bits
   * - β
     - ``rnd16(sin θ_b·nx_j + cos θ_b·nz_j)``
     - signed, 16 fraction bits
   * - D0, E0
     - see `Delay tracking`_
     -
   * - aperture
     - see `Aperture and window index`_
     -
   * - A or B
     - B when ``floor(g / 2^dax_log2g)`` is odd, else A
     -
   * - enabled
     - b < ``beams``
     -

All products are exact before the one rounding shown. A constant that does
not fit its field saturates (a and α to 34 bits, β to 19, λ to 26, c to 48
unsigned and D0 to 20). This only happens with geometry far outside the
register ranges.

Delay tracking
~~~~~~~~~~~~~~

With a_i and c_i the integers a·2^16 and c·2^16, define for every output n

  X(n) = c_i + n·a_i + 16384·n²,

which is 65,536 times the squared distance d². The delay index is

  D(n) = 0 if X(n) < 64, else the integer D ≥ 1 with
  64·(2D − 1)² ≤ X(n) < 64·(2D + 1)²,

which is 16·d rounded half up. The hardware tracks D without a square root.
It keeps the signed error E = X(n) − 64·(2D − 1)². At n = 0, D0 = D(0) and
E0 = c_i − 64·(2·D0 − 1)², computed by setup with an integer square root.
From one output to the next X grows by 16384·(2n + 1) + a_i, where the first
part is common to all contexts, and the step δ = D(n+1) − D(n) is found by
trial of every δ from −8 to +8. The invariant is 0 ≤ E < 512·D for D ≥ 1 and
E < 0 for D = 0. If the constants would call for a step outside −8 to +8 the
step is limited to that range and the invariant no longer holds for that
context (this cannot happen for geometry that the host derives from a real
array).

The read position in 1/16 samples is

  P(n) = t_b + 8n + D(n).

It never decreases and advances by at most 16 per output.

Buffer window and clamp
~~~~~~~~~~~~~~~~~~~~~~~

Output n is computed in the period of line sample m = n + L. The four taps of
a read are the samples i − 1 to i + 2, where i = floor(P/16). A read is inside
the buffer window when m − 1015 ≤ i − 1 and i + 2 ≤ m − 8, so

  P_lo(m) = 16·(m − 1014),  P_hi(m) = 16·(m − 10) + 15.

A position outside the window is clamped to it, P_c = min(max(P, P_lo),
P_hi). The clamp keeps P_c monotone and within 16 per output. A clamped
context is inactive, and if it was otherwise active (enabled, inside the
aperture and facing), the ``clamp`` flag is set.

Aperture and window index
~~~~~~~~~~~~~~~~~~~~~~~~~

In F-number mode (``ap_fixed`` = 0), with F_i the F-number times 2^12 and
l_i the lateral offset times 2^16, setup computes the scaled offset
λ = rnd(F_i·l_i, 18), which is 4F·l in units of 1/256 sample. The context
is inside the aperture when |λ| ≤ 256·n, and its window index is

  w = clamp(64 + floor(λ / (4n)), 0, 127),

which is exact. At n = 0 the index is 64, and only a context with λ = 0 is
inside the aperture. Each engine finds the quotient with a pipelined
seven-step restoring division of |λ| by 4n, because only quotients up to 64
matter before the clamp.

In fixed-aperture mode (``ap_fixed`` = 1), with h⁻¹ from
``DESC_INV_APERTURE`` in Q1.31, setup computes ν = l_i·h⁻¹_i (exact, 47
fraction bits). The context is inside the aperture when |ν| ≤ 2^47, and its
window index is clamp(64 + floor(ν / 2^41), 0, 127), constant over the line.

The facing test keeps G(n) = 2α_i + n·β_i (with α_i and β_i the constants
times 2^16). The element faces the focal point when G(n) > 0.

A context is active in output n when it is enabled, inside the aperture,
facing and not clamped.

Interpolation and apodization
-----------------------------

The phase φ = P_c mod 16 selects four coefficients h[φ][0..3] (signed Q1.14,
table ``COEF``, cubic Lagrange at reset). With x the four taps (samples
i − 1 to i + 2 of the line, each zero if it lies before line sample 0 or at
or after the end of the line's sample range),

  y = sat16(rnd(Σ_t h[φ][t]·x_t, 13)),

so y carries one more fraction bit than the samples. With the window weight
v = WIN[bank][w] (unsigned Q1.15), the main term is

  main = sat24(rnd(y·v, 7)).

The dual-apodization term is y itself, added to sum A or sum B by the
context's pattern bit. An inactive context adds zero to all three sums. A
saturation in the terms of an active context sets the ``saturate`` flag.

The Lagrange reset values are, for μ = φ/16,

  h0 = −μ(μ−1)(μ−2)/6, h1 = (μ+1)(μ−1)(μ−2)/2,
  h2 = −(μ+1)μ(μ−2)/2, h3 = (μ+1)μ(μ−1)/6,

each rounded to the nearest multiple of 2^−14 (halves away from zero).

Sums and cascade
----------------

Each slice forms, per beam and output sample, the main sum M, the sum A and
the sum B over its 64 channels. Sums are 32-bit signed. The cascade adds the
slices' sums, head first, with saturation to 32 bits (``saturate``). With
24-bit terms over 256 channels the sums cannot saturate.

Cascade
~~~~~~~

Each period with an output (or a dropped line's turn) a slice sends six
64-bit beats on the cascade in six consecutive cycles, carrying the 12 sums
in the word order M0, A0, B0, M1, A1, B1, M2, A2, B2, M3, A3, B3. Beat j
carries word 2j in bits 31:0 and word 2j + 1 in bits 63:32. The layout slice
sends three beats with the two-beam words. Beside the data run the valid bit,
the tag (the line's ``line_id``), the first-output flag and the mark.

A slice at position p adds the upstream beat to its own and registers the
result in three stages, so the hop costs three cycles, and it delays its own
sums by 3p cycles so that every slice adds the same output sample. The head
slice ignores its input. A slice compares the upstream valid, tag and first flag
with its own in the first beat of each period in which either is valid. If
they agree and the upstream is valid, the slice accepts the upstream for the
period. If they disagree, it treats the upstream as zero for the whole period,
marks the period and sets ``cascade``. A slice with no output of its own in
that period sends nothing downstream (valid low). A dropped line's turn is
sent with zero sums, the first flag and the mark.

On every later beat of a period whose upstream it accepted, the slice checks
the upstream valid again. If the valid is low on such a beat, which happens
when the upstream slice is reset inside the period, the slice adds zero from
that beat to the end of the period, marks the period and sets ``cascade``.
``cascade`` is set at most once per period.

The mark that a slice sends on a beat is the OR of its own line mark, of any
mark it raised on this or an earlier beat of the period, and of the upstream
mark of every beat of the period up to this one that it added. The mark of a
period is the OR of the marks of its beats, so a mark raised on a later beat
reaches the terminal output of that period. The terminal slice also drives
its cascade output. Its cascade output carries the line mark without the mark
of an output FIFO overflow, which reaches only the stream.

Coherence weighting
-------------------

The terminal slice weights the main sum of each beam by the coherence of its
A and B sums when the line's ``coh_en`` is 1. The A and B sums are first
narrowed to 24 bits with saturation (``saturate``), which only acts on a
faulty upstream because 256 terms of 16 bits always fit. With a_k and b_k
the narrowed A and B sums of output k of the line (zero for k outside 0 to
N − 1) and W the line's window,

  S_AB = Σ a_k·b_k, S_AA = Σ a_k², S_BB = Σ b_k², for k from n − W/2 to
  n + W/2 − 1.

If S_AA or S_BB is zero the weight is ε. Otherwise, for X in S_AA and S_BB,
e_X = floor(floor(log2 X) / 2) and m_X = floor(X / 2^(2e_X − 14)) (a left
shift when 2e_X < 14), so m_X lies in 2^14 to 2^16 − 1, and

  q_X = floor(2^31 / sqrt(m_X)), which equals isqrt(floor(2^62 / m_X)),
  t = floor(S_AB·q_AA / 2^(e_AA + e_BB + 8)),
  ρ = min(floor(t·q_BB / 2^25), 32768).

The weight is ρ when ρ ≥ ε and ε otherwise, in Q1.15. With ``coh_en`` 0 the
weight is 32768. The weighted main sum is rnd(M·weight, 15), which always
fits 32 bits because the weight is at most one. The main sum is delayed by
a fixed 16 periods whatever W is, so the latency does not depend on W. A
period without an output sample carries a weighted sum of 0.

Baseband
--------

Per line and beam the baseband starts from zero state at output 0.

1. Gain: x = sat18(rnd(M_w, gain_shift)), where M_w is the weighted main
   sum (a plain right shift for gain_shift 0).
2. NCO: the phase of output n is θ_n = nco_phase_b + n·nco_inc modulo 2^32.
   It is an angle, not an accumulator, so its wrap is intended. The table
   index is the phase rounded to 12 bits, k = ((θ_n + 2^19) mod 2^32) >> 20.
   The quarter-wave table holds T[j] = round(32767·sin(2πj/4096)) for
   j = 0 to 1,024 (1,025 entries, halves away from zero). With
   q = k[11:10] and j = k[9:0], sin(k) is T[j], T[1024 − j], −T[j] and
   −T[1024 − j] for q = 0 to 3, and cos(k) = sin((k + 1024) mod 4096).
3. Mixer: I = sat18(rnd(x·cos(k), 15)), Q = sat18(rnd(−x·sin(k), 15)).
4. CIC, three stages, decimation R: for each input, y1 += I, then y2 += y1,
   then y3 += y2 (each stage adds the updated value of the stage before).
   The integrators hold 32, 46 and 58 bits, enough for 16,384 full-scale
   inputs, so they never wrap. The decimation instants are the outputs n
   with (n + 1) mod R = 0, plus the line's last output if N is not a
   multiple of R. At each instant v = y3 is taken, and three combs
   c1 = v − v', c2 = c1 − c1', c3 = c2 − c2' (primes are the previous
   instant's values, zero before the first) give z = sat18(rnd(c3,
   cic_shift)). I and Q are filtered alike.
5. FIR: at each instant, o = sat16(rnd(Σ_k h[k]·z_(j−k), 16)) over k = 0 to
   30, with h from the line's FIR bank (signed Q1.14) and z before the
   line's first instant zero.

Output stream
-------------

Each decimation instant j of a line yields one beat per active beam, in beam
order. ``tdata`` carries I in bits 15:0 and Q in bits 31:16, ``tid`` the
beam, ``tuser[0]`` is 1 on the beam's first beat of the line, ``tuser[1]`` is
the line mark on the beam's last beat and 0 elsewhere, and ``tlast`` is 1 on
the beam's last beat. Every beam of every delivered line ends with exactly
one ``tlast`` beat. A line is marked when any of its periods was marked in
any slice (abort, spacing, cascade disagreement or drop) or when its output
overflowed the FIFO.

The output holds 2,052 beats, the 2,048 of the FIFO and four ahead of the
port. When a beat does not fit, the rest of the line is dropped and every
beam of the line that has not had its ``tlast`` beat owes one termination
beat (``tdata`` 0, ``tuser[1]`` 1, ``tlast`` 1, ``tuser[0]`` 1 if it is the
beam's first beat). Owed terminations are written in beam order ahead of any
later beat as soon as there is room. A beat that leaves the port makes room
for an owed termination within five cycles. A line whose first beat
arrives while terminations are still owed is dropped whole, writes no beat
and is counted in ``LINES_DROPPED`` (``line_drop``). A dropped line (abort or late setup)
writes one termination beat per active beam. If those beats find
terminations still owed, the dropped line is itself dropped whole and
counted. If they do not fit, they become owed like any other termination,
which alone does not set ``fifo_full``. Non-terminal slices keep
``m_axis_tvalid`` low.

``LINES_OUT`` counts lines whose every beam ended with a ``tlast`` beat
written to the FIFO, termination beats included, and ``LINES_MARKED`` those
among them with the mark. A line that reaches the output is counted either
in ``LINES_OUT`` or in ``LINES_DROPPED``. ``LINES_DONE`` counts lines whose
last output period was issued, so a dropped line, which has no output
period, is not counted there. A spacing error marks every line that still
has an output period to come. A cascade disagreement or drop marks the period, and
so the line at the output. Inactive contexts never set ``saturate``.

Latency
-------

With ``tready`` high and the FIFO empty, the cycle count from the sample
enable of the period that computes output n = jR + R − 1 to the beat j of
beam 0 on the stream is fixed for a given k and R. It does not depend on the
geometry, the beam count or the line. A line's last instant whose decimation
group holds two or more outputs, and a dropped line's termination beats
(counted from the sample enable of the period of its turn), come with the
same latency. A last instant whose group holds one output comes 16 − k
cycles later when k is below 16. The measured values are in the README.
