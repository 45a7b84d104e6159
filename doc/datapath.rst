Kigoma-DBF datapath
===================

This page describes how the slice is built inside: the units, the schedule
that shares them, and the contracts between units. What is seen at the ports
is in :doc:`interface`, which takes precedence.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Job
   * - ``kdb_regs``
     - APB4 register file, descriptor staging and push, flags, counters,
       interrupt, table access
   * - ``kdb_line_seq``
     - Descriptor queue, commit at the trigger, line table, period schedule,
       sample ring address, setup start, errors of the line timeline
   * - ``kdb_ctx_setup``
     - Element table, per-line context constants with an integer square root
   * - ``kdb_delay_gen``, ``kdb_delay_engine``
     - 32 lanes of delay tracking, clamp, aperture, window index by
       restoring division, and facing test
   * - ``kdb_sample_buf``
     - 1,024-sample ring per channel in two banks of 4-sample words, write
       staging, tap selection, zero substitution
   * - ``kdb_interp_apod``
     - 4-tap 16-phase filter, window lookup, main and dual-apodization terms
   * - ``kdb_beam_sum`` with ``kdb_adder_tree`` and ``kdb_cascade``
     - Three adder trees, beam accumulation, alignment delay, cascade
   * - ``kdb_coherence`` with ``kdb_coh_weight``, ``kdb_rsqrt`` and
       ``kdb_split_mul``
     - Window sums, reciprocal square root, weight. Two multiplier sets are
       shared over the beams within a period, so periods must be at least
       eight cycles apart.
   * - ``kdb_baseband`` with ``kdb_nco_mixer``, ``kdb_cic``, ``kdb_fir``,
       ``kdb_out_fifo``
     - Gain, mixer, CIC, FIR, output FIFO and stream
   * - ``kdb_ram_sp``, ``kdb_rst_sync``
     - RAM and reset synchronizer wrappers

Schedule
--------

Work is organized as contexts, one per channel and beam. A lane holds eight
contexts and visits each once per period, one per cycle. There are
``channels · beams / 8`` lanes (32 in the product, 4 in the layout slice).
Slot s of lane e is channel ``e·(8/beams) + s / beams`` and beam
``s mod beams``, where beams is the configured count. In the product, lane e
owns channels 2e (slots 0 to 3) and 2e + 1 (slots 4 to 7). Contexts of beams
at or above a line's ``beams`` are disabled by setup.

Contracts between units
-----------------------

Period command
  ``kdb_line_seq`` asserts ``period_o.start`` for one cycle per accepted
  sample period, one cycle after the accepted ``sample_en``, in the same
  cycle as ``sample_we_o``. Every other field is valid in that cycle only.
  ``tag.valid`` says that an output sample is computed in this period. A
  dropped line's turn has ``tag.valid``, ``tag.first``, ``tag.last`` and
  ``tag.drop`` with n = 0. In a trigger's cycle, ``tag.mark``,
  ``own_end`` and ``own_open`` already include that trigger's close.
  ``line_tab_o[entry]`` holds the line parameters for as long as the entry
  is in use.

Lane slots
  ``kdb_delay_gen`` emits ``slot_o`` for eight consecutive cycles per period
  (slot 0 to 7), slot 0 thirteen cycles after ``start``, whether or not the
  period has an output. ``req_o[e].valid`` is set in slot s when the period
  has an output and the line is not dropped. ``kdb_sample_buf`` (3 cycles)
  and ``kdb_interp_apod`` (10 cycles, the saturate event one cycle later)
  pass the slot sideband on aligned with their lane outputs. The slots must
  start at most 64 cycles after ``period_o.start``, or the bottom of the
  read window could be overwritten. The configured beam count must be 1, 2
  or 4.

Sums
  ``kdb_beam_sum`` asserts ``sum_o.valid`` for one cycle per period, whether
  or not the period has an output, with the period's tag. ``kdb_coherence``
  does the same on ``wsum_o``, one period tick in, one out. The back end runs
  on these ticks, so it flushes a line's tail in the periods that follow.

Context constants
  ``kdb_ctx_setup`` writes one context per cycle at most through
  ``ctx_wr_o`` into the set named by ``set_sel``. A setup request is a
  one-cycle ``valid`` pulse. A new request while setup runs abandons the
  running one. ``setup_rsp_o.done`` pulses once when the last context of a
  setup is written, with the cycle count from the request.

Table access
  ``kdb_regs`` sends ``tab_req`` to the unit that holds the table (element
  table in ``kdb_ctx_setup``, window and coefficients in
  ``kdb_interp_apod``, FIR banks in ``kdb_baseband``). Reads return
  ``tab_rsp.rdata`` in the next cycle. Index is the word offset within the
  table: ``4·element + word`` for ``TAB_ELEM``, ``128·bank + entry`` for
  ``TAB_WIN``, ``4·phase + tap`` for ``TAB_COEF`` and ``32·bank + k`` for
  ``TAB_FIR``. A read returns the 16-bit value in bits 15:0 with bits 31:16
  zero, for the signed entries too. Writes past a table's end are ignored.
  The register file checks table use before it writes.

Events
  Each unit drives the bits of ``kdb_evt_t`` that it owns with one-cycle
  pulses. The top level ORs them into the register file.

FIR schedule
------------

The FIR is in transposed form with 16 multiply-accumulate lanes. Each
decimation instant gets a pass of 16 steps that adds the new input times
every coefficient into the partial sums of the four beams and both rails.
A lane forms its product from four registered 9-by-8-bit limb products,
adds them to the partial sum in carry-save form and resolves the carry in
two stages, so a pass reads each partial sum one cycle after it issues the
tap and writes the new one six cycles after. That is well inside the 16
cycles before the next pass reads it. A line's last instant can
follow the previous instant by one period (R = 2, k = 8, odd depth), so the
last instant and a dropped line's turn take a one-step pass that only
produces the output, and never delays the next line.

Accuracy budget
---------------

``make test-accuracy`` compares the slice's I/Q with a float64 reference
that reads at the same 1/16-sample positions, with the same cubic Lagrange
coefficients and the same window table as the slice. You can break down the
error of its convex line, the case with the least margin, with
``make accuracy-budget``. It starts from a float64 chain with exact delays,
band-limited interpolation, the exact Hann window and a float baseband, and
moves to the bit-exact model one step at a time in the order of the table.
Each figure is the error energy of one step relative to the energy of the
float64 chain's I/Q.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Source
     - Step
     - Error (dB)
   * - Delay grid
     - Read positions on the 1/16-sample grid
     - −36.6
   * - Interpolation filter
     - Four-tap 16-phase filter (cubic Lagrange, Q1.14 coefficients) in
       place of band-limited interpolation
     - −37.9
   * - Window and apodization
     - 128-entry Q1.15 window table
     - −42.0
   * - Delay grid
     - Integer delay tracking
     - −64.2
   * - Interpolation filter
     - Rounding of y
     - −78.0
   * - Window and apodization
     - Integer window index and aperture
     - −75.2
   * - Window and apodization
     - Rounding of the main term
     - −121.3
   * - Baseband
     - Gain rounding
     - −93.4
   * - Baseband
     - NCO table
     - −91.9
   * - Baseband
     - Mixer rounding
     - −92.5
   * - Baseband
     - CIC rounding
     - −82.5
   * - Baseband
     - FIR rounding
     - −70.9

The first three steps are shared by the slice and the test's reference, so
the test sees only the other nine.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Source
     - All steps (dB)
     - Steps the test sees (dB)
   * - Delay grid
     - −36.6
     - −64.2
   * - Interpolation filter
     - −37.9
     - −78.0
   * - Window and apodization
     - −42.0
     - −75.2
   * - Baseband
     - −70.5
     - −70.5
   * - Total
     - −33.5
     - −62.8

Against the exact float64 chain the convex line is only 33.5 dB below
signal, set by the grid and the four-tap filter. The echoes of a single
diverging-wave transmit add up almost incoherently across the aperture
(coherence factor 0.018), so the sum does not average these per-channel
errors down. Relative to the reference's own energy the error that the test
sees is −62.7 dB, the model's figure in the log of ``make test-accuracy``.

Most of that error comes from the delay tracking, although only 28 of the
140,620 active reads differ from the reference's float rounding. Each of
them lands a full sixteenth of a sample away, on the other side of a
rounding tie. The window index differs in 16 reads and the activity in none.
The test's margin is therefore set by a few near-tie reads rather than by
the word widths.

The steps' energies add up to both totals within 0.2 dB, so the sources are
practically uncorrelated. The target fails when a sum is more than 1 dB
from its total, when the float64 chain after the first three steps differs
from the test's reference, or when the chain's hardware end differs from the
model in any main sum or I/Q value. The target takes about 40 s and is part
of ``make test``.
