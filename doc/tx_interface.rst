Kigoma-DBF transmit sequencer specification
===========================================

The transmit sequencer drives the pulsers of 64 transducer elements and gives
the receive slice its line trigger. It walks a list of event descriptors held
in its own event memory. For each event it computes one fire delay per
element from the element positions and the event's focus or plane-wave
direction, and then plays one of four programmable waveforms on every
element of the aperture, each element starting at its own delay. Events
repeat at a programmed pulse repetition interval (PRI) with no jitter. Four
instances, strapped with their position, drive a 256-element probe. One of
them is the master, which walks the list and tells the others through a
sync word which event to prepare and when to start it, so that all four fire
in the same clock cycle. The block is usable alone, with no slice, and the
slice does not change for it.

The product build has 64 elements and the layout build 16. Wherever this
document says 64 elements, read ``CONFIG.elements``.

This document specifies what you see at the ports and registers, clock by
clock, and the arithmetic of every delay, so that you can predict every
output bit from the register values and the tables. The top module is
``kdb_tx``. The register map with every field and reset value is in
:doc:`tx_registers`. How the block is built inside is in
:doc:`tx_datapath`.

Clock and reset
---------------

The block has one clock (``clk``, 400 MHz, the same clock as the slice) and
one asynchronous active-low reset (``rst_n``). Every input other than
``rst_n`` and ``hv_fault`` is synchronous to ``clk``. Transmit time has a
resolution of one clock, 2.5 ns. ``rst_n`` clears ``tx_p``, ``tx_n`` and
``tx_active`` at once through the asynchronous clear of the fault clamp (see
`High-voltage fault`_), without a clock edge and with the clock stopped.
Everything else sees ``rst_n`` through a two-stage synchronizer in both
directions, so every other register and every other output changes only at a
rising edge of ``clk``, and the clock must run for the rest of the block to
reset. With ``rst_n`` first sampled low at edge a, the inputs sampled at
edge a are the last that the block acts on, and the block is in reset from
edge a + 1. With ``rst_n`` first sampled high at edge r, the inputs sampled
at edge r + 2 are the first that the block acts on, so the cycle that ends
at edge r + 2 is the first cycle after reset. A low pulse of ``rst_n`` that
no rising edge samples clears the pulser outputs and ``tx_active`` until the
clamp's clear is released and has no other effect. After power-up the other
outputs are undefined until edge a + 1.

While the block is in reset, from edge a + 1 up to edge r + 2:

* ``tx_p`` and ``tx_n`` are all low, so every element is clamped,
* ``tx_active``, ``line_trigger``, ``ready_out`` and ``irq`` are low,
  ``line_event`` and ``sync_out`` are zero,
* ``halt_out`` is high,
* ``s_apb_pready`` is low, so no APB access completes,
* ``sync_in``, ``ready_in`` and ``halt_in`` are ignored.

An APB access that completes at edge a + 1 is the last one before the reset.
It completes. A ``COMMIT`` there writes the event memory, which reset keeps,
and any other write is undone by the reset.

The pulser outputs and ``tx_active`` are low from the moment ``rst_n`` falls
and stay low until the clamp's clear is released after reset (see
`High-voltage fault`_). ``halt_out`` comes from a flop that reset sets, so it
rises at edge a + 1. It drops at the first rising edge of ``clk`` after the
block leaves reset, so an instance in reset holds every other instance
halted (see `Several instances`_). An APB access whose setup phase falls in
the first cycle after the block leaves reset completes normally, with the
one wait state of every access.

Reset clears every register, flag and counter to its reset value, the
element table to zero and every waveform run to the end code. The event
memory is not cleared. Its content stays valid through a reset, and you
must rewrite the tables and registers but not the descriptors.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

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
     - Strap, position of the instance on the probe (elements 64·position
       to 64·position + 63)
   * - ``sync_master``
     - in
     - 1
     - Strap, 1 for the master
   * - ``s_apb_psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``,
       ``pstrb``, ``pprot``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - APB4 request
   * - ``s_apb_prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``tx_p``
     - out
     - 64
     - Positive pulser drive of element i in bit i
   * - ``tx_n``
     - out
     - 64
     - Negative pulser drive of element i in bit i
   * - ``tx_active``
     - out
     - 1
     - An event is playing, for the T/R switches and receiver blanking
   * - ``line_trigger``
     - out
     - 1
     - One-cycle pulse at the trigger offset of an event, for the slice's
       ``trigger``
   * - ``line_event``
     - out
     - 8
     - Index of the triggering event while ``line_trigger`` is high, else 0
   * - ``sync_out``
     - out
     - 12
     - Sync word to the slaves (master only, zero on a slave)
   * - ``sync_in``
     - in
     - 12
     - Sync word from the master (ignored on the master)
   * - ``ready_out``
     - out
     - 1
     - The instance is armed or has the delays of the prepared event
   * - ``ready_in``
     - in
     - 1
     - AND of the slaves' ``ready_out`` (master only)
   * - ``halt_out``
     - out
     - 1
     - The instance is in reset or has halted
   * - ``halt_in``
     - in
     - 1
     - OR of the other instances' ``halt_out``
   * - ``hv_fault``
     - in
     - 1
     - Asynchronous fault from the high-voltage supply monitor, active high
   * - ``irq``
     - out
     - 1
     - Any enabled sticky flag is set

Every output except ``s_apb_prdata`` and ``s_apb_pslverr`` comes straight
from a flop. ``tx_p``, ``tx_n`` and ``tx_active`` are flops with the
asynchronous clear of the fault clamp (see `High-voltage fault`_). The pulser
code of element i is:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - ``tx_p[i]``
     - ``tx_n[i]``
     - Element
   * - 0
     - 0
     - Clamped to ground
   * - 1
     - 0
     - Driven to the positive rail
   * - 0
     - 1
     - Driven to the negative rail
   * - 1
     - 1
     - Never occurs

Using the block alone
~~~~~~~~~~~~~~~~~~~~~

An instance used alone is strapped as master, with ``ready_in`` tied high,
``halt_in`` tied low and ``sync_in`` tied to zero. Its ``sync_out``,
``ready_out`` and ``halt_out`` can be left open.

APB4
----

The register file is an APB4 completer on ``clk`` with a 12-bit byte
address. An access takes exactly one wait state: ``pready`` is low in the
first cycle of the access phase and high in the second, together with
``prdata`` and ``pslverr``. The only exception is a ``COMMIT`` or
``READBACK`` that meets a descriptor fetch of the sequencer on the same
event page, which takes one more wait state (see `Requests that meet`_). A
write takes effect in the cycle ``pready`` is high. A read returns the value
that the register held in the first cycle of the access phase. A write with
``pstrb`` other than 4'b1111 fails. ``pprot`` is ignored. An access to an
unmapped address fails, and an address whose bits 1:0 are not zero is
unmapped. A write to a read-only register fails, and a read of a write-only
register returns 0. A failed access answers with ``pslverr`` and changes
nothing.

Throughout this document, w is the cycle in which ``pready`` is high for a
write. A control pulse that a write causes (``CMD.abort``, ``CMD.flip``, the
setting of ``CTRL.run``) reaches the sequencer in cycle w + 1.

Operation
---------

Loading a run
~~~~~~~~~~~~~

While ``CTRL.run`` is 0 and the instance is idle, you load:

1. the element table, with the position (x, z) and the disable bit of each
   of the instance's 64 elements,
2. the four waveform tables,
3. the descriptors, each written into the eight staging words
   (``DESC`` window) and committed with one write to ``COMMIT`` naming the
   page and index,
4. on the master, ``PAGE`` (the page to start with), ``FRAME_FIRST`` (the
   first event index of a frame) and ``FRAMES`` (the number of frames, 0 to
   run until stopped), and on every instance ``ON_TIME`` and ``IRQ_MASK``.

Then you set ``CTRL.run`` on every slave and last on the master. The order
matters only for speed, because the master waits until every slave is
armed. Every instance must hold the same event memory content, and each
holds its own element table. The waveform tables are normally the same in
every instance.

A write of 1 to ``CTRL.run`` fails while the synchronized ``hv_fault``
level is high (``STATUS.fault``), and while the instance is stopping
(``STATUS.stopping``). Otherwise it sets ``CTRL.run``, and if the instance
was idle it drops ``halt_out`` and arms the instance. The instance is armed
from w + 2 (``STATUS.armed``, ``ready_out``), so a master sends its first
prepare word in w + 3 at the earliest. On an armed or active instance it
changes nothing. The element and waveform tables and ``PAGE`` are locked
from then until the instance is idle again (``STATUS.running`` returns to
0), and a write to them fails.

Instance states
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - State
     - ``STATUS``
     - Meaning
   * - Idle
     - ``running`` 0
     - ``CTRL.run`` is 0. Sync words, ``ready_in`` and ``halt_in`` are
       not acted on, except that a sync word halts a slave that has not
       halted already (see `Errors`_).
   * - Armed
     - ``running`` 1, ``armed`` 1
     - ``CTRL.run`` is 1 and no event has been prepared yet. A slave
       waits for the master's first word, the master for ``ready_in``
       high and ``halt_in`` low. ``halt_in`` does not halt an armed
       instance.
   * - Active
     - ``running`` 1, ``armed`` 0
     - Events are being prepared and fired.
   * - Stopping
     - ``running`` 1, ``stopping`` 1
     - The run ends at a frame end and the last event plays out.
       ``CTRL.run`` is 0 when you cleared it, and stays 1 on the slaves
       and on a master that reached ``FRAMES``, until the instance is
       idle.

A halt takes any state to Idle with ``CTRL.run`` cleared.

Event timeline
~~~~~~~~~~~~~~

Event k of a run starts at cycle T_k. T_k is defined at the ports as the
cycle in which ``tx_active`` rises for an event that drives any element,
and in which an element with delay 0 shows the first clock of its waveform.
For an event that drives nothing, T_k is the same cycle, although no port
shows it except ``line_trigger``.

The master, once armed, waits for a cycle in which ``ready_in`` is high and
``halt_in`` is low. It sends the prepare word for the event at index
``FRAME_FIRST`` of page ``PAGE`` in the next cycle P (the word is on
``sync_out`` in cycle P) and is active from P. The master and every slave
fetch that descriptor in cycle P + 2, check it and compute its delays. A
slave drops ``ready_out`` by cycle P + 2 and raises it again when its delays
are ready. The master sends the first start word in cycle T_0 − 4, where
T_0 − 5 is the first cycle at or after P + 3 in which its own delays are
ready, ``ready_in`` is high and ``halt_in`` is low.

After that, for every event k:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cycle
     - What happens
   * - T_k − 4
     - The master sends the start word on ``sync_out``. It names the
       next event to prepare and carries the frame bit of event k.
   * - T_k − 3
     - Every instance starts event k internally. The delays of event k
       become active, and ``EVENTS`` counts the start (and
       ``FRAMES_STARTED`` when the frame bit is set).
   * - T_k − 2
     - Every instance requests the descriptor of the next event, the one
       named in the start word.
   * - T_k + τ_i
     - Element i shows the first clock of its first run.
   * - T_k to T_k + E_k − 1
     - ``tx_active`` is high.
   * - T_k + offset_k
     - ``line_trigger`` is high and ``line_event`` holds the index of
       event k, if the trigger is enabled in the descriptor.
   * - At most T_k − 2 + 256
     - The delays of the next event are in its shadow set and its checks
       are done.
   * - T_{k+1} = T_k + PRI_k
     - The next event starts.

τ_i is the fire delay of element i (see `Fire delays`_), L the length of the
event's waveform in clocks, and E_k = max(τ_i + L) over the elements that
the event drives. ``tx_active`` stays low for an event that drives no
element, which is the case for an empty waveform (L = 0), an aperture
without an enabled element of this instance, or every element of the
aperture disabled. When E_k equals PRI_k and the next event drives an
element, ``tx_active`` stays high into it without a low cycle.

Element i plays its runs back to back, with no gap between runs of one clock:
run j occupies the cycles from T_k + τ_i + (the sum of the lengths of runs 0
to j − 1) for the length of run j. After its last run the element is
clamped. An element that is not driven in the event stays clamped
throughout.

The master chooses the next event in cycle T_k − 5, when it decides the
start word of event k:

* the same index while repeats of event k remain (an event plays
  ``repeats`` + 1 times in a row),
* else ``FRAME_FIRST`` after an event with ``last_in_frame`` set, which
  ends the frame,
* else the next index, with index 255 followed by index 0.

Each repeat is a full event, with its own fetch, checks, delays, start,
``EVENTS`` count and line trigger. T_{k+1} = T_k + PRI_k holds exactly
through repeats, frame ends and page flips.

Frames and stopping
~~~~~~~~~~~~~~~~~~~

A frame starts with the first repeat of the event at ``FRAME_FIRST`` and
ends after the last repeat of an event with ``last_in_frame``. The master
decides whether the next frame starts in cycle T_f − 5, where T_f is the
start that the next frame's first event would have. The run stops there if
``CTRL.run`` reads 0 in that cycle, or if ``FRAMES`` is not 0 and the run
has already started that many frames. The master reads ``FRAMES`` when it
sends its first prepare word, and ``FRAME_FIRST`` each time it chooses the
first event of a frame, so you can write both at any time.

To stop, the master sends the stop word in cycle T_f − 4 instead of the
start word, and every instance enters Stopping. An instance in Stopping
leaves ``tx_active`` and its elements to finish the last event, which ends
by T_f because of the overrun check, and then goes Idle in the first cycle
in which every element is clamped and idle. It then sets the ``stopped``
flag and clears ``CTRL.run``, which unlocks its tables.

The start word of the last event of a frame names the first event of the
next frame, so every instance fetches, checks and computes that event
before the stop word arrives, although it never starts. Its checks still
apply. A descriptor out of range or an overrun halts the instance as in
`Errors`_, with that event in ``HALT_EVENT``, and the run then ends in the
halt instead of the stop. ``SATURATED`` counts its saturated elements and the
``saturate`` flag is set for them, but ``EVENTS`` does not count it.

You stop a run by clearing ``CTRL.run`` on the master. A clear with w at or
before T_f − 6 stops the run at the frame that ends at T_f, and a later one
at the end of the next frame. Clearing ``CTRL.run`` on an active slave
aborts the run (see `Errors`_). Clearing it on an armed instance returns it
to Idle without a halt, unless the clear meets the master's first prepare
word (see `Requests that meet`_). Clearing it on a stopping instance changes
nothing else.

Event pages and the page flip
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The event memory holds two pages of 256 descriptors. A run fetches from one
page, the page in use (``STATUS.page``). While ``STATUS.running`` is 1, a
``COMMIT`` to the page in use fails with ``pslverr``, and commits to the
other page succeed. ``READBACK`` works on both pages at any time.

On the master, writing 1 to ``CMD.flip`` while ``CTRL.run`` is 1 sets
``STATUS.flip_pending``. The master applies a pending flip when it chooses
the first event of a frame, in cycle T_k − 5 of the last event of the
previous frame, and clears ``flip_pending``. The start word of that event
names the other page, and every later fetch uses it. A flip with w at or
before T_k − 6 therefore takes effect at the next frame, and a later one at
the frame after. A pending flip is dropped when the run ends.

The page in use of every instance, master included, is the page named by
the last prepare or start word of the run, from the cycle after the word,
and ``PAGE`` before the first word. ``PAGE`` follows the page in use while
``STATUS.running`` is 1. An instance requests the descriptor named by a
word in the second cycle after it, so the page is always in use one cycle
before its first fetch, and every slave changes page at the same event as
the master. A write to ``CMD.flip`` fails on a slave, and on the master
while ``CTRL.run`` is 0.

You change the events of a running system by committing to the other page
of every instance, waiting for the last commit to complete, and then
requesting the flip on the master.

Descriptor staging, commit and read-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The eight staging words (``DESC`` window, word w at 0x100 + 4w) hold one
descriptor. They are always readable and writable and keep their values
after a commit. A write to ``COMMIT`` writes all 256 bits into the page and
index it names, in one macro write, so the sequencer never reads a
half-written descriptor. A write to ``READBACK`` fills the staging words
from the page and index it names. A commit stores the descriptor as it is,
reserved bits included, and does not check it. The checks happen when the
sequencer fetches it.

Descriptor
----------

.. list-table::
   :header-rows: 1
   :widths: 8 10 18 64

   * - Word
     - Bits
     - Field
     - Meaning
   * - 0
     - 1:0
     - ``mode``
     - 0 focused, 1 plane wave, 2 and 3 reserved
   * - 0
     - 3:2
     - ``waveform``
     - Waveform table played by every element
   * - 0
     - 4
     - ``trigger_enable``
     - 1 pulses ``line_trigger`` in this event
   * - 0
     - 5
     - ``last_in_frame``
     - 1 ends the frame after the last repeat of this event
   * - 0
     - 15:8
     - ``repeats``
     - The event plays ``repeats`` + 1 times (1 to 256)
   * - 0
     - 23:16
     - ``first_element``
     - First element of the aperture, as a global index 64·position + i
   * - 0
     - 31:24
     - ``last_element``
     - Last element of the aperture, global index
   * - 1
     - 19:0
     - ``pri``
     - Pulse repetition interval in clocks, 512 to 1,048,575
   * - 2
     - 19:0
     - ``trigger_offset``
     - Line trigger offset in clocks, below ``pri``
   * - 3
     - 31:0
     - ``t_ref``
     - Reference time in clocks, unsigned, 14 fraction bits
   * - 4
     - 25:0
     - ``scale``
     - s = f_clk / c in clocks per length unit, unsigned, 34 fraction bits
   * - 5
     - 26:0
     - ``term_x``
     - Focused: focus x, signed, in length units. Plane wave: a = s·sin θ,
       signed, 34 fraction bits
   * - 6
     - 26:0
     - ``term_z``
     - Focused: focus z, signed, in length units. Plane wave: b = s·cos θ,
       signed, 34 fraction bits
   * - 1 to 7
     - others
     - reserved
     - Stored and read back, ignored by the sequencer

Word w occupies bits 32w + 31 to 32w of the 256-bit memory word, and staging
word w is descriptor word w. Element i of an instance at position p is in
the aperture when ``first_element`` ≤ 64·p + i ≤ ``last_element``. It is
driven in the event when it is in the aperture, its disable bit is 0, and
the waveform is not empty.

A descriptor is out of range when:

* ``mode`` is 2 or 3,
* ``pri`` is below 512,
* ``trigger_offset`` is not below ``pri`` (also with ``trigger_enable``
  at 0),
* ``first_element`` is above ``last_element``.

Tables
------

Element table
~~~~~~~~~~~~~

Each of the 64 entries holds the element position (x along the array, z
into the body) in the length unit of 2^-17 mm, as a signed 26-bit value
(±256 mm), and a disable bit for a dead element. A disabled element is never
driven and takes no part in the largest delay or the saturation count.

Waveform tables
~~~~~~~~~~~~~~~

Each of the four tables holds up to 64 runs. A run is a level and a length:

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Meaning
   * - 11:10
     - level
     - 0 clamp, 1 positive, 2 negative, 3 end code
   * - 9:0
     - length
     - Run length minus one, so 1 to 1,024 clocks

A waveform ends at its first end code, or after run 63 when it has none. Its
length L is the sum of the lengths of the runs before the end code (0 to
65,536 clocks), and ``WAVE_LEN`` shows it from the cycle after the write
that changed it. A waveform whose run 0 is the end code is empty and drives
nothing, which makes a receive-only event. At reset every run is the end
code.

Fire delays
-----------

Number formats
~~~~~~~~~~~~~~

The host computes every sine, cosine, reciprocal and t_ref, so the hardware
has no trigonometry and no divider. Lengths are in the unit u = 2^-17 mm.
Formats are two's complement. ``rnd(v, f)`` is the integer v shifted right
by f with round half up, ``floor((v + 2^(f−1)) / 2^f)``, with arithmetic
shifts of signed values.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Quantity
     - Format
     - The host sets it to
   * - x_i, z_i
     - signed 26 bits, u
     - the element position rounded to the nearest u
   * - X, Z (focus)
     - signed 27 bits, u
     - the focus rounded to the nearest u
   * - s
     - unsigned 26 bits, 2^-34 clocks per u
     - f_clk / c · u rounded to the nearest 2^-34
   * - a, b
     - signed 27 bits, 2^-34 clocks per u
     - s·sin θ and s·cos θ, each rounded to the nearest 2^-34
   * - t_ref
     - unsigned 32 bits, 2^-14 clocks
     - see `Choosing t_ref`_

At 1,400 to 1,650 m/s, s·2^34 lies between 31,775,030 and 37,449,143, so s
keeps 25 significant bits.

Arithmetic
~~~~~~~~~~

For each element i of the instance that is in the aperture and not
disabled, whether or not the waveform is empty, and with t16 = 4·t_ref (the
reference time with 16 fraction bits):

Focused mode:

#. dx = X − x_i and dz = Z − z_i, exact, signed 28 bits.
#. S = dx² + dz², exact, unsigned 55 bits.
#. r = floor(sqrt(16·S)), the distance in quarter units truncated, 30 bits.
#. p = rnd(s·r, 20), the path time with 16 fraction bits (s·r carries 36).
#. τ16 = t16 − p, signed 40 bits.

Plane-wave mode:

#. q = a·x_i + b·z_i, exact, signed 55 bits with 34 fraction bits.
#. τ16 = t16 + rnd(q, 18), signed 40 bits.

In both modes the delay is v = rnd(τ16, 16), a whole number of clocks
rounded half up. If v is below 0 the delay is 0, and if v is above 65,535
the delay is 65,535. Either case sets the ``saturate`` flag and adds one to
``SATURATED`` per element, and the event still fires. No intermediate value
can overflow its width.

The flag and the count change while the delays are computed, one element at
a time, in an order and at cycles that this specification leaves free. All
of them are complete, and can be read in ``FLAGS`` and ``SATURATED``, by the
first cycle in which the event's delays are ready. That cycle comes before
the start word of the event and, on a slave, before ``ready_out`` rises for
it. An event that halts for ``overrun`` has its saturated elements counted,
while an event that halts for ``range`` is not computed and counts none. A
halt does not cut short a computation in progress, so its saturated elements
can still be flagged and counted after the halt cycle, at the latest 256
cycles after the fetch.

The largest delay of an event is the largest delay, after saturation, over
these elements of the instance, and 0 when there are none.

Error budget
~~~~~~~~~~~~

The testbench compares each element's fire clock with t_ref − s·d_i, where
d_i is the distance from the focus to element i (or with
t_ref + a·x_i + b·z_i), computed in float64 from the physical geometry and
rounded to the nearest clock. It allows the neighbouring clock only when the
exact time lies within 1/64 clock of a rounding boundary. The arithmetic
error of τ before the final rounding is therefore held to 1/128 clock. The
worst case, at 1,400 m/s (s = 2.18·10^-3 clocks per u) and a path of 230 mm
(3.02·10^7 u), is:

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Source
     - Focused, clocks
     - Plane wave, clocks
   * - Element and focus positions, ±u/2 per coordinate
     - 3.08·10^-3 (√2·u·s)
     - 1.54·10^-3 (√2·u·s/2)
   * - Square root truncation, below u/4
     - 0.55·10^-3
     -
   * - s rounding, 2^-35 per u over 230 mm
     - 0.88·10^-3
     -
   * - a and b rounding, 2^-35 per u over 80 mm each
     -
     - 0.61·10^-3
   * - Rounding to 16 fraction bits
     - 0.01·10^-3
     - 0.01·10^-3
   * - t_ref grid, 2^-14
     - 0.06·10^-3
     - 0.06·10^-3
   * - Total
     - 4.58·10^-3
     - 2.22·10^-3
   * - Allowance (1/128)
     - 7.81·10^-3
     - 7.81·10^-3

Choosing t_ref
~~~~~~~~~~~~~~

You choose one t_ref per event, the same in every instance, over the whole
probe (all 256 elements of a four-instance system, every element of the
event's aperture) so that every τ_i is at least zero:

* focused, t_ref ≥ max over the aperture of s·d_i,
* plane wave, t_ref ≥ max over the aperture of −(a·x_i + b·z_i),

rounded up to the 2^-14 grid. The smallest such t_ref makes the earliest
element fire at T_k. Because t_ref is unsigned, a plane wave for which
a·x_i + b·z_i is positive over the whole aperture takes t_ref = 0, and its
earliest element then fires at T_k plus the smallest of those terms. The
largest path of the specified geometries (convex radius up to 80 mm, 256
elements, focus up to 200 mm at ±45°) is about 230 mm, or 65,714 clocks at
1,400 m/s, which t_ref holds. A delay spread above 65,535 clocks saturates.

Overrun check
~~~~~~~~~~~~~

An event must end before the next one starts. When the delays of an event
are ready, and before it starts, each instance checks that the largest delay
plus L is at most ``pri`` of the event, for an event that drives any of its
elements. An event that fails the check does not fire: the instance halts
with the ``overrun`` flag, hundreds of cycles before T_k, and ``halt_out``
halts the others before they fire it. The event recorded in ``HALT_EVENT``
is the failing event. Because the halt also clamps the event that is still
playing, that event is cut short in every instance alike.

As a backstop, an element that would still count or play the previous event
at T_k or later, when the delays of event k are loaded in cycle T_k − 3,
halts the instance in cycle T_k − 2 with the ``busy`` flag. This cannot
happen when every instance holds the same descriptors and waveforms, and it
lets at most the cycle T_k of event k reach the ports.

On-time limit
~~~~~~~~~~~~~

``ON_TIME`` limits the number of clocks that one element may drive (level
positive or negative) in one event. When an element would drive for the
(``ON_TIME`` + 1)-th clock of an event, it is clamped instead for the rest of
that event, and the ``on_time`` flag is set. The event itself goes on, and
``tx_active`` is unchanged. When c is the cycle of the first clamped clock at
the element's ports, ``FLAGS.on_time`` reads 1 from cycle c + 1, so ``irq``
rises in cycle c + 2 when ``IRQ_MASK.on_time`` is 1.

Several instances
-----------------

Connections
~~~~~~~~~~~

Four instances drive a 256-element probe, with ``position`` 0 to 3. One
of them is strapped with ``sync_master`` high. The master's ``sync_out``
drives every slave's ``sync_in`` directly, with no flop in between, because
the start latency below counts on it. The master's ``ready_in`` is the AND
of the slaves' ``ready_out``, and each instance's ``halt_in`` is the OR of
the other three ``halt_out``, both through logic only. Every instance holds
the same event memory content and its own element table.

Sync word
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - command
     - 0 none, 1 prepare, 2 start, 3 stop
   * - 2
     - frame
     - Start only, the started event is the first of a frame
   * - 3
     - page
     - Prepare and start, page of the event to prepare
   * - 11:4
     - index
     - Prepare and start, index of the event to prepare

A word is present for one cycle. Between words, and on a slave always,
``sync_out`` is zero.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Command
     - What a slave does
   * - Prepare
     - Expected only while armed, and not in the cycle after another
       prepare word. The slave is active from the second cycle after the
       word, in which it fetches the named event. It checks the event,
       computes its delays and raises ``ready_out`` when they are ready.
   * - Start
     - Expected only while active with the delays ready. The slave starts
       the prepared event internally in the next cycle, so the event
       starts at the ports 4 cycles after the word (T_k − 4 to T_k), and
       then prepares the named event.
   * - Stop
     - Expected only while active. The slave enters Stopping.
   * - Any
     - Ignored by a halted slave, from its halt cycle h until the setting
       of ``CTRL.run`` reaches it in cycle w + 1. A word in cycle w + 1 or
       later is judged by the rows above.

Any other word halts the slave with the ``sync`` flag. The master starts
itself in the same cycle as the slaves, so every instance fires event k at
the same T_k.

``ready_out`` is high while the instance is armed, and while it is active
with the delays of the prepared event ready and checked. It is low in
reset, in Idle, in Stopping, and from the cycle after the instance receives
a prepare or start word until the delays of the named event are ready. The
master uses ``ready_in`` only before its first start word.

Halts between instances
~~~~~~~~~~~~~~~~~~~~~~~

A halt is decided in some cycle h (see `Errors`_). In every case:

* ``halt_out`` is high from h + 1 until the next successful write of 1 to
  ``CTRL.run``,
* ``CTRL.run`` reads 0 and ``STATUS.running`` reads 0 from h + 1,
* a master sends no sync word from h + 1,
* every element is clamped and ``tx_active`` is low from cycle h + 3, or
  from j + 2 when the instance saw ``halt_in`` high in a cycle j of h − 1
  or h (see below),
* an event whose start would be issued in cycle h or later is not started,
* a line trigger due in cycle h + 2 or later is not sent.

An active or stopping instance that sees ``halt_in`` high in cycle j halts
in cycle j + 1 with the ``halt_in`` flag, and clamps from cycle j + 2. An
instance that halts for a cause of its own in cycle j does not halt again
in j + 1, but it still clamps from j + 2. When ``halt_in`` comes from
another instance's halt at h = j − 1, every instance therefore clamps from
the same cycle h + 3, also one that halts for a cause of its own one cycle
after the first. No instance drives a cycle of an event that another one
does not, and a partial aperture never fires. ``halt_in`` is not acted on
while armed or idle, and the master does not send its first prepare word
while ``halt_in`` is high.

Because ``halt_out`` is high in reset, a reset of one instance alone halts
the other active instances. The reset instance clamps at once, when
``rst_n`` falls between edges a − 1 and a, and raises ``halt_out`` at edge
a + 1. The others halt through ``halt_in`` and clamp from edge a + 3, so an
event in flight is cut short 3 to 4 cycles earlier in the reset instance. No
later event fires. A reset master also sends no further word from a + 1, and
a slave reset alone has ``ready_out`` low, so the master cannot start a new
run without it. After the reset you reload the reset instance's tables and
registers, clear the flags of the others, and start again as in
`Loading a run`_.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 34 20 36 10

   * - Case
     - Halt cycle h
     - What happens
     - Flag
   * - Descriptor out of range
     - the second cycle after the cycle in which the descriptor is
       fetched (P + 4 for the first event, T_k for the event after
       event k), before its start
     - Halt, the event does not fire, recorded in ``HALT_EVENT``
     - ``range``
   * - Largest delay plus L above ``pri``
     - when the delays are ready, before its start
     - Halt, the event does not fire, recorded in ``HALT_EVENT``
     - ``overrun``
   * - An element still counting or playing at the next start
     - T_k − 2
     - Halt, at most cycle T_k of event k shows
     - ``busy``
   * - Delay below 0 or above 65,535
     -
     - Saturated, ``SATURATED`` counts each element, event fires
     - ``saturate``
   * - An element reaches the on-time limit
     -
     - That element clamped for the rest of the event
     - ``on_time``
   * - Synchronized ``hv_fault`` level high while armed, active or
       stopping
     - the first such cycle
     - Outputs cleared at once, then the halt (see `High-voltage fault`_)
     - ``hv_fault``
   * - ``halt_in`` while active or stopping, high in cycle j
     - j + 1
     - Halt, clamped from j + 2
     - ``halt_in``
   * - A start word while the delays are not ready, or any word that a
       slave does not expect in its state (Idle included)
     - the cycle after the word
     - Halt
     - ``sync``
   * - ``CMD.abort`` while ``CTRL.run`` or ``STATUS.running`` is 1, or
       ``CTRL.run`` cleared on an active slave
     - w + 1
     - Halt
     - ``abort``
   * - ``COMMIT`` to the page in use while running
     -
     - ``pslverr``, nothing changes
     -
   * - Write to the element or waveform tables or ``PAGE`` while
       running, a refused ``CTRL.run`` or ``CMD.flip``, unmapped address,
       partial write, write to a read-only register
     -
     - ``pslverr``, nothing changes
     -

Every halt clamps all outputs, lowers ``tx_active``, raises ``halt_out``,
clears ``CTRL.run``, sets its flag, adds one to ``HALTS[cause]`` (the cause
is the flag bit, 0 to 6) and writes ``HALT_EVENT``. ``HALT_EVENT`` names the
failing event for ``range`` and ``overrun``, and otherwise the last event
started in the run, or, when none has started, the prepared event if the
halt is in the cycle of its fetch (P + 2 for the first event) or later, and
otherwise index 0 of page 0. A ``CMD.abort`` while idle does nothing and
does not fail. A run ended by a stop is not a halt. It sets the ``stopped``
flag and leaves ``halt_out`` low.

A halted slave ignores every sync word from its halt cycle h until the
setting of ``CTRL.run`` reaches it in cycle w + 1. Such a word sets no
flag, adds nothing to ``HALTS`` and leaves ``HALT_EVENT`` as it is. This
covers the master's start word that is already on the link when the slave
halts. A slave that halts for ``CMD.abort`` in cycle T_k − 5, for example,
receives the start word of event k in T_k − 4, because the master sees the
halt on ``halt_in`` only in that cycle. A slave that is idle after a stop or
a reset has not halted and still halts on any word.

The instances can disagree on whether event k started when the first halt
of a run falls in cycle T_k − 4 or T_k − 3. The instances that halt in
T_k − 3 or earlier do not start the event, while the others start it
internally and count it in ``EVENTS`` (and ``FRAMES_STARTED``) before they
halt. Every instance clamps from T_k at the latest, so no port shows the
event, but ``EVENTS``, ``FRAMES_STARTED`` and ``HALT_EVENT`` can then
differ by one event between instances.

Every flag is sticky and cleared by writing 1 to its bit in ``FLAGS``.
``irq`` is high in the cycle after any flag whose ``IRQ_MASK`` bit is 1 is
set, and low in the cycle after no such flag is set. The counters
``EVENTS``, ``FRAMES_STARTED``, ``SATURATED`` and ``HALTS`` stop at
2^32 − 1 and do not wrap. After a halt you clear the flags, reload whatever
you need, and set ``CTRL.run`` again on every instance as for a new run.

High-voltage fault
------------------

``hv_fault`` asserts the asynchronous clear of the pulser flops (two per
element) and the ``tx_active`` flop directly, so every element is clamped
and ``tx_active`` falls at once, without a clock edge and with the clock
stopped. The input also sets a catch flop asynchronously, and a two-flop
synchronizer takes the synchronized level (``STATUS.fault``) from that flop.
A pulse of any width is therefore caught, including one that ends before the
next rising edge of ``clk``. The catch flop is cleared synchronously at a
rising edge at which ``hv_fault`` is low and the synchronized level is
already high.

In the rules below, e_n is the n-th rising edge of ``clk`` after ``hv_fault``
rises, and f is the first rising edge at which ``hv_fault`` is low again
(f = e_1 for a pulse that ends before e_1).

* When the level is low as ``hv_fault`` rises and no earlier pulse is
  still waiting to raise it, the level rises at e_2 and falls at the later
  of f + 2 and e_5, where f + 2 is the second rising edge after f. It is
  therefore high for at least 3 cycles, and for exactly 3 cycles when
  ``hv_fault`` is low at e_3.
* A pulse that rises while the level is already high keeps it high, and
  the level falls at f + 2. When such a pulse rises in the last cycle of a
  level, the level falls at its e_1 and is high again from its e_2. It then
  falls at the later of f + 2 and e_5 if ``hv_fault`` is still high at e_1,
  and at e_3 if the pulse ends before e_1. That level of one cycle is the
  only one shorter than 3 cycles.
* A pulse that rises while the level is low, after the e_1 of an earlier
  pulse and before the level rises for that pulse, raises the level at its
  own e_1, and the level falls at the later of f + 2 and e_4.
* While the synchronized level is high, the ``hv_fault`` flag is set in
  every cycle, so a write of 1 to clear it has no lasting effect.
* An instance halts in the first cycle of the synchronized level in which
  it is armed, active or stopping. When that is the level's first cycle,
  ``halt_out`` rises at e_3.
* A write of 1 to ``CTRL.run`` fails while the level is high.
* The clear is asserted from the moment ``hv_fault`` rises. It is released
  synchronously at the second rising edge after the synchronized level
  falls, provided that no further pulse has risen by then, which is the
  later of f + 4 and e_7 after a lone pulse of the first rule. A pulse
  that rises in the last cycle of a level counts as a further pulse, so
  the clear is held until the level that it raises has fallen. By then an
  instance that was running as the level rose has halted, and one armed
  later has not yet started an event, so the pulser flops load the clamp
  code.

A pulse that ends while the block is in reset, after edge a + 1 and before
edge r + 1, leaves no trace. ``hv_fault`` that is still high at edge r + 1
counts as a pulse that rises just after that edge, in the first cycle after
reset, so the level rises at r + 3. In silicon, a pulse that rises within
the setup time of e_1 can reach the level one edge later than these rules
give.

Other instances that do not see ``hv_fault`` themselves halt through
``halt_in`` and clamp 2 cycles after the faulted instance's ``halt_out``
rises.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Meeting
     - Outcome
   * - ``COMMIT`` and a descriptor fetch of the same page
     - A page is in use from the cycle before its first fetch, so a commit
       that would meet a fetch of its page fails with ``pslverr``. A
       commit whose access phase starts before the page is in use
       completes and is read by the fetch. Should the two still meet on
       one macro, the fetch goes first and the commit waits one cycle
       with ``pready`` low.
   * - ``READBACK`` and a descriptor fetch of the same page in one cycle
     - The fetch goes first. The read-back waits one cycle with ``pready``
       low and then completes. The two pages are separate macros, so a
       read-back of the other page does not wait.
   * - ``CMD.flip`` and the choice of a frame's first event
     - The flip applies to that frame when its pulse arrives in the cycle
       of the choice (w + 1 = T_k − 5) or earlier, and to the next frame
       when it arrives later.
   * - ``CMD.abort`` and a start
     - A halt at w + 1 cancels a start that would be issued in cycle
       w + 1 or later, and clamps from w + 4 an event that already
       started.
   * - ``CTRL.run`` cleared and the last event of a frame
     - The master reads ``CTRL.run`` in cycle T_f − 5. A clear with w at
       or before T_f − 6 stops the run at this frame end, a later one at
       the next.
   * - Flag set and write-one-to-clear in one cycle
     - The flag stays set.
   * - Counter increment in the cycle of a read
     - The read returns the value before the increment.
   * - ``hv_fault`` and a start
     - The outputs stay cleared. The start may be issued, but the halt
       follows within three clocks and before the clear is released, so
       the event never reaches the ports of this instance.
   * - ``halt_in`` and a start
     - ``halt_in`` high in cycle j cancels a start that would be issued in
       cycle j + 1 or later, and clamps from j + 2 an event already
       started.
   * - Table write and ``CTRL.run`` being set
     - One APB port orders them. A table write that completes before the
       ``CTRL.run`` write succeeds. One after it fails, because
       ``STATUS.running`` is 1 from w + 1.
   * - Two halt causes in one cycle
     - One halt. Every flag of the cycle is set, and ``HALTS`` and
       ``HALT_EVENT`` take the cause with the lowest flag bit.
   * - ``CTRL.run`` cleared on an armed master and its first prepare word
     - A clear that reaches the master in cycle P − 1, in which it would see
       ``ready_in`` high and ``halt_in`` low, takes effect first. The master
       sends no word and returns to Idle without a halt. A clear that
       reaches it in P or later finds it active, and the run stops at a
       frame end as described in `Frames and stopping`_.
   * - ``CTRL.run`` cleared on an armed slave and the master's first
       prepare word
     - A clear that reaches the slave in cycle P − 1, P or P + 1 takes
       effect first, so the word meets an idle slave. The slave halts in
       P + 1 with the ``sync`` flag, and the other instances halt through
       ``halt_in``. A clear that reaches the slave in P + 2 or later finds
       it active and aborts the run.
   * - ``halt_in`` and a write of 1 to ``CTRL.run`` in one cycle
     - The write succeeds and arms the instance, which does not act on
       ``halt_in`` while armed.
   * - A write of 1 to ``CTRL.run`` and the rise of the synchronized
       ``hv_fault`` level
     - The write is judged on the level in w. When the level's first cycle
       is w + 1, the write succeeds and the instance is armed in w + 2. It
       halts there if the level is still high, and ``halt_out`` is high
       from w + 3. After a level of one cycle (see `High-voltage fault`_) the
       run goes ahead.
