Kigoma-DBF color-flow processor specification
=============================================

The color-flow processor takes I/Q beats in the receive slice's output
format, stores each ensemble of firings, removes clutter along slow time with
a programmable matrix filter, forms the lag-zero and lag-one
autocorrelations, sums them over a few gates in depth, and delivers
velocity, power and variance for every gate. It is usable alone, with no
slice and no transmit sequencer. The top module is ``kdb_cf``.

This document specifies what you see at the ports and registers, clock by
clock, so that you can predict every output beat from the input beats and
the register writes. The register map with every field and reset value is
in :doc:`cf_registers`, and the arithmetic of every output bit is in
:doc:`cf_datapath`.

Clock and reset
---------------

The block has one clock (``clk``, 400 MHz, the slice's clock) and one
asynchronous active-low reset (``rst_n``). Every other input is synchronous
to ``clk``. ``rst_n`` reaches the block through a two-stage synchronizer in
both directions, so every register and every output of the block changes
only at a rising edge of ``clk``, and the clock must run for a reset to act.
With ``rst_n`` first sampled low at edge a, the inputs sampled at edge a are
the last that the block acts on, and the block is in reset from edge a + 1. With ``rst_n`` first sampled high at edge r,
the inputs sampled at edge r + 2 are the first that the block acts on, so
the cycle that ends at edge r + 2 is the first cycle after reset. A low
pulse of ``rst_n`` that no rising edge samples has no effect, and after
power-up the outputs are undefined until edge a + 1.

While the block is in reset, from edge a + 1 up to edge r + 2,
``s_axis_tready``, ``m_axis_tvalid``, ``s_apb_pready`` and ``irq`` are low,
so no port accepts or offers a transfer. A transfer that completes at edge
a + 1 is the last one before the reset. A beat accepted there is lost with
the rest of the block's state, an output beat offered there counts as sent,
and an APB access there completes, but its write has no effect. The output
payload (``m_axis_tdata``, ``m_axis_tid``, ``m_axis_tuser`` and
``m_axis_tlast``) is undefined while ``m_axis_tvalid`` is low, in reset as at
other times.

Reset returns every register, flag and counter to its reset value and both
filter pages to zero, frees both buffers, empties the output FIFO and drops
every gate in flight. A beat that was offered and not yet accepted is
neither taken nor counted. The content of the buffers is not cleared, but
no buffer is read before it has been written again. After a reset the block
is idle with ``CTRL.run`` at 0, and you must rewrite the settings, the
threshold and both filter pages.

An APB access whose setup phase falls in the first cycle after the block
leaves reset completes normally with the one wait state of every access.
``s_axis_tready`` comes from a flop and rises in the second cycle after the
block leaves reset, so a beat offered in the first cycle waits one cycle and
is then accepted and discarded as an idle beat.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - Byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - Write strobes, all four must be set
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1
     - Completion and error
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - Input handshake
   * - ``s_axis_tdata``
     - in
     - 32
     - I in bits 15:0, Q in bits 31:16, signed
   * - ``s_axis_tid``
     - in
     - 2
     - Beam
   * - ``s_axis_tuser``
     - in
     - 2
     - Bit 0 on a beam's first beat of a line, bit 1 the line mark on its
       last beat
   * - ``s_axis_tlast``
     - in
     - 1
     - A beam's last beat of a line
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - Output handshake
   * - ``m_axis_tdata``
     - out
     - 64
     - Velocity, power, variance and flags of one gate
   * - ``m_axis_tid``
     - out
     - 5
     - Slot s = l·B + b
   * - ``m_axis_tuser``
     - out
     - 2
     - Bit 0 on a slot's first gate, bit 1 on the first beat of an
       ensemble
   * - ``m_axis_tlast``
     - out
     - 1
     - A slot's last gate
   * - ``irq``
     - out
     - 1
     - Any flag set whose ``IRQ_MASK`` bit is set

The top takes the configuration struct ``CFG`` (``kdb_cf_cfg_t``) and the
structs that pass between its units as type parameters. The product
configuration holds 16,384 beats per buffer, 16 filter lanes (M up to 16)
and a 64-beat output FIFO, and ``CONFIG`` reads these values back.

APB4
----

The register file is an APB4 completer on ``clk`` with a 12-bit byte
address. Every access takes exactly one wait state: ``pready`` is low in the
first cycle of the access phase and high in the second, together with
``prdata`` and ``pslverr``. A write takes effect at the end of the cycle in
which ``pready`` is high. A read returns the value that the register held in
the first cycle of the access phase. ``pprot`` is ignored.

An access fails, answers with ``pslverr`` and changes nothing when:

* its address is unmapped (see :doc:`cf_registers`), which includes every
  address whose bits 1:0 are not zero,
* it is a write with ``pstrb`` other than 4'b1111,
* it is a write to a read-only register,
* it is a write to ``SHAPE``, ``GATES`` or ``HOLD`` while ``CTRL.run`` is 1
  or ``STATUS.idle`` is 0,
* it writes 1 to ``CTRL.run`` with a setting out of range (see
  `Settings`_), which also sets ``FLAGS.settings``,
* it writes a coefficient of a locked filter page (see `Filter pages`_),
  which also sets ``FLAGS.page``.

Throughout this document, w is the cycle in which ``pready`` is high for a
write. The register file presents the new value of a setting, of
``CTRL.run``, ``PAGE_SEL`` or ``THRESHOLD`` to the datapath from cycle
w + 1.

Streams
-------

Input beats
~~~~~~~~~~~

The input is the slice's output stream. A beat is taken in a cycle in which
``s_axis_tvalid`` and ``s_axis_tready`` are both high. ``tdata`` holds I in
bits 15:0 and Q in bits 31:16, both signed. ``tid`` names the beam b. A
beam's line is D beats, the first with ``tuser[0]`` set and the last with
``tlast`` set, and a line that the sender marks as damaged carries
``tuser[1]`` on its last beat. The lines of the B beams of one firing may
arrive interleaved beat by beat, as the slice sends them, or one whole line
after another, in any beam order.

Each accepted beat is registered and takes effect one cycle later: the
block classifies it, writes it, ends its line or starts its ensemble in the
cycle after the one in which it was accepted, with ``CTRL.run`` and the
settings of that later cycle. In this document a line ends, and a firing is
complete, in that later cycle.

Ensemble order
~~~~~~~~~~~~~~

An ensemble is N rounds of L line positions. Firing f = n·L + l of an
ensemble (round n = 0 to N − 1 outer, line position l = 0 to L − 1 inner)
is one line of each of the B beams. Beam b of line position l fills slot
s = l·B + b, so an ensemble has S = L·B slots, and gate g of that line is
sample x_n of gate g of slot s. Gates count from 0 at the line's first
beat. The ensemble must fit one buffer: N·L·B·D must not exceed
``CONFIG.capacity``.

The stream carries no line number, so the block counts firings. A firing is
complete when the line of every one of its B beams has ended. The next beat
then belongs to the next firing, and the firing after the last of an
ensemble is firing 0 of the next ensemble.

Output beats
~~~~~~~~~~~~

Every gate of every slot of a delivered ensemble leaves as one beat, in the
order slot 0 to S − 1 outer and gate 0 to D − 1 inner, so an ensemble gives
exactly S·D beats. Ensembles leave in the order in which they were
completed, and a beat leaves in a cycle in which ``m_axis_tvalid`` and
``m_axis_tready`` are both high.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``tdata[15:0]``
     - Velocity, signed, −32,768 standing for −π
   * - ``tdata[31:16]``
     - Power, unsigned Q6.10, log2 of the mean \|y\|² in input LSB²
   * - ``tdata[47:32]``
     - Variance, unsigned Q0.16
   * - ``tdata[48]``
     - Zero flag, R0 = 0
   * - ``tdata[49]``
     - Below flag, power below the ensemble's threshold
   * - ``tdata[50]``
     - Fault flag, the slot's fault bit
   * - ``tdata[63:51]``
     - 0
   * - ``tid``
     - Slot s
   * - ``tuser[0]``
     - Gate 0 of a slot
   * - ``tuser[1]``
     - Gate 0 of slot 0, the first beat of an ensemble
   * - ``tlast``
     - Gate D − 1 of a slot

The values of every field are defined in :doc:`cf_datapath`. ``tdata``,
``tid``, ``tuser`` and ``tlast`` hold still while ``m_axis_tvalid`` is high
and ``m_axis_tready`` is low.

Settings
--------

An ensemble is shaped by N (``SHAPE.rounds``), M (``SHAPE.rows``), L
(``SHAPE.lines``), B (``SHAPE.beams``), D (``GATES.gates``), W
(``GATES.window``), the filter page (``PAGE_SEL``) and the power threshold
(``THRESHOLD``). Each is sampled in the start cycle of an ensemble, which
is the cycle after the one in which its first beat is accepted, or the
cycle in which a
hold-off ends with a free buffer (see `Filling and reading`_). The ensemble
uses those values to its last output beat, whatever you write later.

You write ``SHAPE``, ``GATES`` and ``HOLD`` only while the block is idle
with ``CTRL.run`` at 0. ``PAGE_SEL`` and ``THRESHOLD`` can be written at
any time and apply from the next ensemble whose start cycle is w + 1 or
later.

A write of 1 to ``CTRL.run`` fails with ``pslverr`` and sets
``FLAGS.settings`` when any of these holds:

* N outside 2 to 16,
* M outside 2 to N, or above ``CONFIG.lanes``,
* L outside 1 to 8,
* B outside 1 to 4,
* D outside 8 to 1,024,
* W outside 1 to 8,
* N·L·B·D above ``CONFIG.capacity``.

A write of 0 to ``CTRL.run`` always succeeds.

Operation
---------

Arming
~~~~~~

You load the settings, the threshold and the filter page while the block is
idle, and then write 1 to ``CTRL.run``. From cycle w + 1 the block is armed
(``STATUS.armed``). It accepts and discards every beat, counting each in
``BEATS_IDLE`` with ``FLAGS.idle_beat``, until a beat of beam 0 with
``tuser[0]`` set. That beat starts round 0 of line position 0 of a new
ensemble and is its first written beat.

Because the stream carries no line number, the first ensemble is aligned
with the transmit order only if no line is in flight when RUN is set. You
must therefore set ``CTRL.run`` before the transmit sequence starts, with
the stream quiet. The same rule holds whenever you arm the block again.

Filling and reading
~~~~~~~~~~~~~~~~~~~

The block has two buffers of ``CONFIG.capacity`` beats. Each is in one of
four states, shown in ``STATUS.buffer0`` and ``STATUS.buffer1``: free,
filling, full or reading. An ensemble starts filling a free buffer at its
start cycle, taking buffer 0 when both are free. It becomes full
when its last firing is complete, and its slot fault bits are final then.
The reader takes the oldest full buffer as soon as it is not reading the
other one, reads it, and frees it at its last read. Meanwhile the next
ensemble fills the other buffer.

The ensemble after a complete one starts at the next beat that is a line's
first beat, of any beam. When no buffer is free at that beat, the block
accepts the beat and keeps it. ``s_axis_tready`` stays high in the next
cycle, so one more beat can be accepted and kept, and is then low
(``STATUS.holding``) from the second cycle after the first beat was accepted
until a buffer is freed or for at most ``HOLD`` cycles. A kept beat is
classified in the cycle after it is accepted, so its line shape errors are
flagged and counted then, and it is written when the hold-off ends on a free
buffer. If a buffer is freed in time, the ensemble starts there and nothing
is lost. Otherwise the block discards the whole ensemble
(``STATUS.discarding``). It decides so in the last cycle of the hold-off,
which is cycle a + 1 + ``HOLD`` when the first beat was accepted in cycle a,
and counts the ensemble in ``ENS_LOST`` with ``FLAGS.lost`` in that cycle,
so both read the new value from cycle a + 4 + ``HOLD``. It then accepts the
ensemble's beats without storing them, still counting its firings. The
ensemble after it is treated like any other. With ``HOLD`` at 0 an ensemble
that finds no free buffer is discarded at once. Set ``HOLD`` below the
number of cycles that the sender can absorb, so that the block never
overflows the sender's FIFO (the slice's output holds 2,052 beats).

A stalled output thus costs whole ensembles, never the firing order.
Nothing that has reached a buffer is lost. When ``m_axis_tready`` is low for
long, the output FIFO fills, the reader waits, and the flow resumes when
``m_axis_tready`` returns.

Line shape errors
~~~~~~~~~~~~~~~~~

Each slot of an ensemble has one fault bit, cleared when the ensemble
starts. The fault flag of every output beat of the slot is that bit. A
beam's line ends at its ``tlast`` beat, or when a later rule ends it. Beats
up to the D-th of a line are written as they come. Zero fill writes the
remaining gates of a line as zero, one gate a cycle, with
``s_axis_tready`` low from the second cycle after the beat that caused it
was accepted. The beat that caused it, if it starts a firing, and at most
one beat accepted after it wait.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Case
     - Outcome
     - Counted
   * - Line with ``tuser[1]`` on its ``tlast`` beat
     - Stored as it is, slot fault bit set
     - ``LINES_MARKED``, ``FLAGS.marked_line``
   * - Line whose ``tlast`` comes before its D-th beat
     - Its remaining gates are zero-filled, slot fault bit set
     - ``LINES_SHORT``, ``FLAGS.short_line``
   * - Line with beats past its D-th
     - The beats after the D-th, up to and including the line's ``tlast``,
       are accepted and not written. Slot fault bit set
     - ``LINES_LONG``, ``FLAGS.long_line``
   * - A beat with ``tuser[0]`` of a beam whose line in this firing has
       already started or ended, before every beam of the firing ended
     - The firing is closed: every open or missing line of it is
       zero-filled to D gates and its slot fault bit set. The beat then
       starts the next firing
     - ``FLAGS.closed``, and ``LINES_FILLED`` once per zero-filled line
   * - A beat of a beam with no open line and no ``tuser[0]``
     - Dropped
     - ``BEATS_DROPPED``, ``FLAGS.no_start``
   * - A beat with ``tid`` of B or more
     - Dropped
     - ``BEATS_DROPPED``, ``FLAGS.tid``
   * - The first beat of an ensemble while no buffer is free
     - The beat is accepted and ``s_axis_tready`` held low from the second
       cycle after it for up to ``HOLD`` cycles, then the whole ensemble is
       discarded with its firings counted
     - ``ENS_LOST``, ``FLAGS.lost``
   * - ``CTRL.run`` cleared
     - See `Stopping`_
     - ``ENS_STOPPED``, ``FLAGS.stopped``
   * - Any beat while the block is idle or armed and waiting for beam 0
     - Accepted and discarded
     - ``BEATS_IDLE``, ``FLAGS.idle_beat``

A line can match two rows (a short line that is also marked). It is then
counted in both. A beat that starts a firing while an earlier line of the
same beam is still open also ends that line, and it counts as short when
it had fewer than D beats. That line then counts in both ``LINES_SHORT``
and ``LINES_FILLED``. The other open lines that a closure ends count in
``LINES_FILLED`` only, whatever their length, because their own beams did
not end them. A line that a closure ends counts in ``LINES_FILLED`` and
sets its slot's fault bit even when it already had D beats, because its
``tlast`` never came. It then takes one cycle of zero fill and gets no
zero gate. A dropped beat changes no line and no firing.

An ensemble that is discarded after the hold-off is checked like any
other. Its line shape errors and dropped beats are counted and flagged as
above, and its zero fill holds ``s_axis_tready`` low for the same cycles,
but nothing is written and no fault bit is kept.

A firing that is missing whole from the stream cannot be told apart from
the next one, so such a loss shifts the order of every later ensemble, with
no flag. The slice loses a line whole only on errors that it flags itself
(a trigger that finds no descriptor or a full line table, a line aborted
before its first output, a line dropped while its output FIFO owes
terminations). After any of them you must recover as follows:

#. Stop the transmit sequence.
#. Write 0 to ``CTRL.run`` and wait until the stream is quiet and
   ``STATUS.idle`` reads 1.
#. Write 1 to ``CTRL.run``, then start the transmit sequence again.

Stopping
~~~~~~~~

A write of 0 to ``CTRL.run`` reaches the datapath in cycle w + 1. From then
on:

* the ensemble being filled, if any, is discarded and counted in
  ``ENS_STOPPED`` with ``FLAGS.stopped``, and its buffer is freed,
* an ensemble waiting at its first beat in the hold-off is not started, and
  its beat is accepted as an idle beat,
* an ensemble being discarded after the hold-off stops being discarded, and
  its remaining beats are idle beats. It stays counted once in
  ``ENS_LOST`` and is not counted in ``ENS_STOPPED``,
* a zero fill stops. The line being filled and the lines still waiting for
  their fill do not count in ``LINES_FILLED``, the waiting beats are idle
  beats, and ``s_axis_tready`` is high again from cycle w + 2,
* every full ensemble and the one being read are read and delivered whole,
* every beat is accepted and discarded as an idle beat.

``STATUS.idle`` reads 1 once ``CTRL.run`` is 0, both buffers are free and
the last beat of the last delivered ensemble has left the output.

Counters and flags
~~~~~~~~~~~~~~~~~~

Every flag of ``FLAGS`` is sticky and cleared by writing 1 to its bit.
``irq`` is high in cycle c + 1 when any bit of ``FLAGS`` and ``IRQ_MASK``
is set in cycle c, so it follows a write to either register by one cycle.
Every counter stops at 2^32 − 1 and stays there until reset, while each
further event still sets its flag. When the last beat of an ensemble leaves
the output in cycle p, ``ENS_DELIVERED`` and ``FLAGS.delivered`` read the
new value from cycle p + 3, and ``irq`` can rise in p + 4.

Filter pages
------------

Each of the two pages holds a 16 by 16 matrix of signed Q2.14
coefficients, H[m][n] at entry 16n + m. An ensemble uses rows 0 to M − 1
and columns 0 to N − 1 of the page that ``PAGE_SEL`` named when its first
beat was written.

A page is in use from the cycle after the start cycle of an ensemble that
names it, up to and including the cycle in which the filter takes its last
column for that ensemble's last gate. An ensemble discarded because RUN was
cleared stops using its page one cycle after it is discarded.
``STATUS.page_busy`` shows the pages in use. A page is locked in cycle w
when:

* it is in use in cycle w, or
* ``CTRL.run`` is 1 in cycle w and ``PAGE_SEL`` names it.

Because the start cycle samples ``PAGE_SEL`` while ``CTRL.run`` is 1, the
page of an ensemble is locked from its start cycle onward.

A coefficient write to a locked page fails with ``pslverr``, sets
``FLAGS.page`` and changes nothing. Reads always succeed. To change the
filter while running, write the page that is not selected, wait until its
``STATUS.page_busy`` bit is 0, and then switch ``PAGE_SEL`` to it.

Timing
------

The figures below hold with ``m_axis_tready`` high.

Pipeline depth
~~~~~~~~~~~~~~

When the reader is idle as an ensemble completes, the latency from the
cycle in which its last beat is accepted to the cycle in which its first
output beat is offered on ``m_axis_tvalid`` is

  T = N·(1 + ⌈(W − 1)/2⌉) + M + 52

cycles. The first N·(1 + ⌈(W − 1)/2⌉) cycles read the gates that the
window of gate 0 needs, the M cycles move the filter outputs of a gate on
one per cycle, and 52 cycles are the fixed depth of the input register,
the handover, the memory, the autocorrelation, the estimator and the output FIFO. An
ensemble that completes while the reader is still reading the one before
waits for it, so its latency is longer. ``make test-cf-smoke`` measures T
and checks it against this formula.

The reader starts a gate only with a credit. It holds one credit for each
of the 64 FIFO entries, spends one at the start of each gate, and gets it
back when the gate's beat leaves the output. At N = 2, with the output
ready, at most 31 gates hold a credit (W = 8, M = 2, measured by
``make test-cf-smoke`` as 33 credits left at the least), so the credits
never hold back the reader while the output is ready.

Hold-off at a handover
~~~~~~~~~~~~~~~~~~~~~~

An ensemble of S slots arrives in N·S·D cycles at one beat a cycle. The
reader needs longer for it. It leaves ⌈(W − 1)/2⌉ gate slots of N cycles
free after every line but the last for the window's tail, frees the buffer
at its last read, then waits max(N·⌈(W − 1)/2⌉, M) cycles for the last
line's tail and the last gate's rows, and can take the next full buffer 2
cycles later. It therefore starts one buffer every

  P = N·S·D + N·(S − 1)·⌈(W − 1)/2⌉ + max(N·⌈(W − 1)/2⌉, M) + 2

cycles when a full buffer is always waiting. Send back-to-back ensembles at
one beat a cycle with the output ready, starting with both buffers free and
the reader idle (as after arming), and ensembles 0 and 1 of that sequence
are not held off. Every later ensemble finds no free buffer at its first
beat, and ``s_axis_tready`` is low from the second cycle after that beat is
accepted for at most

  H = N·(S − 1)·⌈(W − 1)/2⌉ + max(N·⌈(W − 1)/2⌉, M) + 2

cycles. Because M is at most N, H is N·S·⌈(W − 1)/2⌉ + 2 for W of 2 or
more, and M + 2 for W = 1. Only the hold-off of ensemble 2 is shorter, at
N·(S − 1)·⌈(W − 1)/2⌉ + 2 cycles, because the reader took ensemble 0 as
soon as it was full. Every later hold-off is exactly H, which stretches the
input to the reader's rate of one ensemble every P cycles, so the hold-off
stays the same from one ensemble to the next. Set ``HOLD`` to at least H to
lose no ensemble at that rate. ``make test-cf-smoke`` measures the
hold-offs of ensembles 0 to 4 of such a sequence in several shapes and
checks them against these formulas.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Meeting
     - Outcome
   * - Coefficient write in the cycle in which its page is released
     - The page is still in use in that cycle, so the write fails. A write
       with w in the next cycle or later succeeds, unless the page is
       locked again.
   * - Coefficient write in the cycle after the start cycle of an ensemble
       that names the page
     - The write fails, as in every cycle from the start cycle onward.
   * - Claim and release of one page in one cycle, or releases from the
       ingest and from the filter in one cycle
     - Each is counted. The page stays in use while any ensemble uses it.
   * - ``CTRL.run`` cleared in the cycle in which an ensemble becomes full
     - The clear reaches the datapath in w + 1. An ensemble whose last
       firing is complete in cycle w or earlier is delivered. An ensemble
       whose last firing is not complete by cycle w, including one whose
       last line is still being zero-filled, is discarded and counted in
       ``ENS_STOPPED``.
   * - ``CTRL.run`` cleared at an ensemble's first beat
     - A first beat accepted in cycle w − 1 or earlier starts an ensemble,
       which the clear then discards. A first beat accepted in w or later is
       an idle beat.
   * - ``SHAPE``, ``GATES`` or ``HOLD`` written while not idle
     - The write fails and changes nothing. No flag is set.
   * - ``PAGE_SEL`` or ``THRESHOLD`` written with w the start cycle of an
       ensemble
     - The ensemble takes the old value. The next ensemble takes the new
       one.
   * - ``PAGE_SEL`` or ``THRESHOLD`` written while the first beat of an
       ensemble waits in the hold-off
     - The start cycle of that ensemble is the cycle in which the hold-off
       ends with a free buffer, so it takes the new value when w + 1 is that
       cycle or earlier. An ensemble discarded after the hold-off claims no
       page.
   * - Flag set and write-one-to-clear in one cycle
     - The flag stays set.
   * - Counter increment in the cycle of a read
     - The read returns the value in the first cycle of the access phase.
