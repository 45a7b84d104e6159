Kigoma-DBF transmit sequencer datapath
======================================

This page describes how the transmit sequencer is built inside: its units,
where the tables sit, and the contracts between the units at the cycle
level. What is seen at the ports and registers is in :doc:`tx_interface`,
which takes precedence. The package ``kdb_tx_pkg`` holds the configuration
struct ``KDB_TX_CFG``, every named width and every struct named below.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Job
   * - ``kdb_tx_regs``
     - APB4 register file, element table, four waveform tables and their
       lengths, descriptor staging, commit and read-back, arbitration of
       the event memory, flags, counters, ``HALT_EVENT``, interrupt
   * - ``kdb_tx_sequencer``
     - Instance state, sync words, ``ready_out``, ``halt_out``, event
       choice, repeats, frames, page flip, PRI timer, fetch, range and
       overrun checks, line trigger, halts and their timing
   * - ``kdb_tx_delay_calc``
     - One pipeline that takes one element per cycle and writes the 64 fire
       delays of an event into the shadow set, with saturation and the
       largest delay
   * - ``kdb_tx_fire``
     - Shadow delay set, 64 element channels (delay counter, waveform
       playback, on-time limit), level to pulser code, output flops with
       the fault clear, ``tx_active``, backstop
   * - ``kdb_tx_fault_sync``
     - Fault clamp wrapper: asynchronous clear from ``hv_fault`` or
       ``rst_n``, synchronous release, a catch flop that ``hv_fault`` sets so
       that every pulse reaches the synchronized fault level, with the catch
       flop and the level synchronizer on the block reset
   * - ``kdb_tx_event_ram``
     - RAM wrapper of one event page, the 256x256 macro when built with
       ``KDB_MACROS``, flops otherwise
   * - ``kdb_rst_sync``
     - Reset synchronizer, shared with the slice

The top level ``kdb_tx`` holds the reset synchronizer, the fault clamp, the
two page RAMs and the four units, and ORs the units' event pulses into the
register file, as the slice does. It registers the straps in flops that load
every cycle and have no reset, so that no unit sees them change between
clock edges.

Where the tables sit
~~~~~~~~~~~~~~~~~~~~

The element table and the waveform tables sit in flops in ``kdb_tx_regs``,
because they are written through the APB and locked while running.

* The delay calculator reads the element table through a one-entry read
  port with one cycle of latency, one element per cycle.
* The four waveform tables leave the register file as one flat flop output
  (``wave_o``, 4 x 64 runs of 12 bits) that is stable while the instance is
  running. The fire unit selects the event's waveform once per event and
  builds one 64-to-1 run multiplexer per element channel from it. These 64
  read ports are the largest logic of the block.
* The waveform lengths go to the sequencer for the overrun check.

Timeline inside
---------------

With T_k the event start at the ports, the sequencer issues the internal
start in cycle c = T_k − 3 (``FIRE_LATENCY`` = 3). The master drives the
start word from its ``sync_out`` flop in cycle c − 1, and a slave registers
``sync_in`` and issues the start in c (``SYNC_LATENCY`` = 4 from the word to
T_k). A halt decided in cycle h raises the ``clamp`` input of the fire unit
from h + 2, which clamps the ports from h + 3 (``HALT_LATENCY`` = 3). An
instance that registers ``halt_in`` high in cycle j + 1 raises ``clamp`` in
that same cycle, which lines it up with the halting instance. It does so
also when it has halted for a cause of its own in j, so two instances that
halt one cycle apart clamp together.

Contracts between units
-----------------------

Every unit has ``clk`` and ``rst_n`` (the synchronized reset). Pulses are
one cycle wide. A struct named as ``x_t`` is a type parameter of the unit,
given the package struct by the top level.

Register file
~~~~~~~~~~~~~

``kdb_tx_regs #(CFG, ctrl_t, status_t, evt_t, fetch_req_t, fetch_rsp_t,
ram_req_t, ram_rsp_t, elem_req_t, elem_rsp_t)``

.. list-table::
   :header-rows: 1
   :widths: 22 8 30 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``position``, ``sync_master``
     - in
     - logic [1:0], logic
     - Straps, for ``CONFIG`` and the ``CMD.flip`` check
   * - ``fault_i``
     - in
     - logic
     - Synchronized ``hv_fault`` level
   * - ``tx_active_i``
     - in
     - logic
     - ``active_o`` of the fire unit, for ``STATUS``
   * - ``halt_in_i``, ``ready_in_i``
     - in
     - logic
     - Port values for ``STATUS``
   * - ``psel`` to ``pslverr``
     - in/out
     - as the slice
     - APB4 completer
   * - ``ctrl_o``
     - out
     - ``kdb_tx_ctrl_t``
     - Control to the sequencer
   * - ``status_i``
     - in
     - ``kdb_tx_seq_status_t``
     - Sequencer state
   * - ``evt_i``
     - in
     - ``kdb_tx_evt_t``
     - Merged event pulses of the three other units
   * - ``fetch_req_i``, ``fetch_rsp_o``
     - in, out
     - ``kdb_tx_fetch_req_t``, ``kdb_tx_fetch_rsp_t``
     - Descriptor fetch
   * - ``ram_req_o``, ``ram_rsp_i``
     - out, in
     - ``kdb_tx_ram_req_t`` [pages], ``kdb_tx_ram_rsp_t`` [pages]
     - Ports of the two page RAMs
   * - ``elem_req_i``, ``elem_rsp_o``
     - in, out
     - ``kdb_tx_elem_req_t``, ``kdb_tx_elem_rsp_t``
     - Element table read port
   * - ``wave_o``
     - out
     - ``kdb_tx_run_t`` [4][64]
     - Waveform tables, flop outputs
   * - ``wave_len_o``
     - out
     - logic [4][17]
     - Waveform lengths, flop outputs
   * - ``on_time_o``
     - out
     - logic [15:0]
     - ``ON_TIME``
   * - ``irq_o``
     - out
     - logic
     - Interrupt, from a flop

Control to the sequencer (``kdb_tx_ctrl_t``)
  ``run`` is ``CTRL.run``. ``run_set`` pulses in w + 1 after a successful
  write of 1 to ``CTRL.run``, also when it was already 1, and the sequencer
  acts on it only while idle. ``abort_request``
  pulses in w + 1 after a write of 1 to ``CMD.abort``, whatever the state.
  ``flip`` pulses in w + 1 after a successful write of 1 to ``CMD.flip``.
  ``page``, ``frame_first`` and ``frames`` are the register values. The
  register file clears ``CTRL.run`` in the cycle after ``evt_i.run_clear``
  and judges the ``CTRL.run``, ``CMD.flip``, ``PAGE``, table and ``COMMIT``
  writes against ``status_i`` and ``fault_i`` of the cycle of the write.
  While ``status_i.running`` is 1 it loads ``PAGE`` from ``status_i.page``.

Sequencer state (``kdb_tx_seq_status_t``)
  ``running``, ``armed``, ``stopping``, ``flip_pending`` and ``page`` are
  the ``STATUS`` fields and come from flops. ``ready`` is the ``ready_out``
  flop and ``delays_ready`` its source for ``STATUS``. ``running`` falls in
  the cycle after a halt or after the end of a stop.

Event pulses (``kdb_tx_evt_t``)
  ``flag[n]`` sets flag n. ``run_clear`` clears ``CTRL.run``. ``halt``
  marks a halt, with ``halt_cause`` (the flag bit), ``halt_page`` and
  ``halt_index`` valid in the same cycle, and the register file writes
  ``HALT_EVENT`` and counts ``HALTS[halt_cause]``. ``event_started``,
  ``frame_started`` and ``saturated`` count ``EVENTS``, ``FRAMES_STARTED``
  and ``SATURATED``. The sequencer drives every field except
  ``flag[FLAG_SATURATE]``, ``flag[FLAG_ON_TIME]`` and ``saturated``, which
  come from the delay calculator and the fire unit, and the top level ORs
  the three. The register file counts at most one per counter and cycle.

The element and waveform tables sit in a module of their own,
``kdb_tx_tables``, inside the register file. It takes the register file's
decode of the APB address and answers its reads, so the tables keep the
access timing of every other register.

A table write or a ``PAGE`` write fails while ``CTRL.run`` or
``status_i.running`` is 1. ``CTRL.run`` covers the cycle between a
successful write of 1 and the rise of ``running``. A write to ``CTRL.run``
in the cycle of ``evt_i.run_clear`` wins over the clear, because its
``run_set`` reaches a sequencer that is idle by then. A failed read returns
0 on ``prdata``.

``WAVE_LEN`` is kept current without a 64-input sum. For each waveform the
register file keeps, besides the length, a running sum up to the end of
each group of eight runs, in which an end code counts 0. In the first cycle
of the access phase of a run write it works out the waveform as it will be
after the write: the group that holds the first end code, the live runs of
that group summed in two fours, and the change of the written run. In the
cycle of the write it adds these to the running sum ahead of that group and
updates the running sums, so ``wave_len_o`` and ``WAVE_LEN`` show the new
length from w + 1. Neither stage has more than two carry-propagate adds in
a row. ``make test-tx-regs`` checks the length in w and w + 1 of every
write.

Event memory and fetch
~~~~~~~~~~~~~~~~~~~~~~

The register file is the only master of the two page RAMs. Each RAM is
read-first with one cycle of read latency, and ``ram_req_o[p]`` drives its
``ce``, ``we``, ``addr`` and ``wdata`` directly.

Fetch
  The sequencer raises ``fetch_req_o.valid`` for one cycle f with the page
  and index. The register file drives that page's RAM in cycle f, and
  ``fetch_rsp_o.valid`` is high in cycle f + 1 with the descriptor, taken
  straight from the RAM output. A fetch is never refused or delayed. The
  sequencer issues at most one fetch per two cycles.

Host access
  A ``COMMIT`` or ``READBACK`` uses the RAM of its page in the first cycle
  of the access phase, unless a fetch uses the same page in that cycle, in
  which case it uses it in the next cycle and ``pready`` rises one cycle
  later. A commit is judged (page in use, running) in the cycle it uses
  the RAM, and writes the staging words into it in that cycle. A read-back
  loads the staging words from the RAM output in the cycle after it uses
  the RAM, which is the cycle ``pready`` is high.

Element table read
~~~~~~~~~~~~~~~~~~

The delay calculator raises ``elem_req_o.valid`` with an index in cycle t,
and the register file returns ``elem_rsp_o`` with ``valid``, the same index
and the entry in cycle t + 1, from a register. A request can come in every
cycle.

Delay calculator
~~~~~~~~~~~~~~~~

``kdb_tx_delay_calc #(CFG, req_t, rsp_t, elem_req_t, elem_rsp_t, wr_t,
evt_t)``

.. list-table::
   :header-rows: 1
   :widths: 22 8 30 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``position``
     - in
     - logic [1:0]
     - Strap, for the global element index
   * - ``req_i``
     - in
     - ``kdb_tx_calc_req_t``
     - Request with the descriptor
   * - ``rsp_o``
     - out
     - ``kdb_tx_calc_rsp_t``
     - Completion with the largest delay
   * - ``elem_req_o``, ``elem_rsp_i``
     - out, in
     - ``kdb_tx_elem_req_t``, ``kdb_tx_elem_rsp_t``
     - Element table read port
   * - ``delay_wr_o``
     - out
     - ``kdb_tx_delay_wr_t``
     - Shadow delay set write port
   * - ``evt_o``
     - out
     - ``kdb_tx_evt_t``
     - ``saturated`` and ``flag[FLAG_SATURATE]`` only, other fields zero

The sequencer raises ``req_i.valid`` for one cycle with the fetched
descriptor, in the cycle after ``fetch_rsp_o.valid``. The calculator keeps
the descriptor fields it needs, reads elements 0 to 63, and writes one
``delay_wr_o`` per element, each index exactly once, at most one per cycle,
in any order. ``enable`` is 1 for an element in the aperture whose disable
bit is 0, and ``delay`` is its saturated delay (0 when ``enable`` is 0).
For each saturated element it pulses ``saturated`` and
``flag[FLAG_SATURATE]``. After the last write it pulses ``rsp_o.done``
with ``largest`` (the largest delay over enabled elements, 0 when none)
and ``any_enabled``. ``done`` comes at most 254 cycles after ``req_i``,
which keeps the whole calculation within 256 cycles of the fetch. A new
request abandons a calculation in progress, whose later writes and
``done`` never appear. The arithmetic is that of the specification, bit
for bit.

The calculator reads element k in cycle r + 1 + k after a request in cycle
r and writes the elements in index order. One limb multiplier forms
dx² + dz² in focused mode and a·x + b·z, with the rounding offset of
rnd(q, 18), in plane-wave mode. In focused mode the sum then passes a
square root with one root bit per stage (30 stages) and a second limb
multiplier for s·r. The plane-wave path leaves the pipeline after the first
multiplier. ``done`` comes 108 cycles after ``req_i`` in focused mode and
73 cycles after it in plane-wave mode (``make test-tx-delay_calc``).

Fire unit
~~~~~~~~~

``kdb_tx_fire #(CFG, ctrl_t, status_t, wr_t, evt_t)``

.. list-table::
   :header-rows: 1
   :widths: 22 8 30 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clear_n``
     - in
     - logic
     - Asynchronous clear of the ``tx_p``, ``tx_n`` and ``tx_active`` flops
   * - ``delay_wr_i``
     - in
     - ``kdb_tx_delay_wr_t``
     - Shadow delay set write port
   * - ``ctrl_i``
     - in
     - ``kdb_tx_fire_ctrl_t``
     - Start, waveform and clamp
   * - ``status_o``
     - out
     - ``kdb_tx_fire_status_t``
     - Idle and backstop
   * - ``wave_i``
     - in
     - ``kdb_tx_run_t`` [4][64]
     - Waveform tables
   * - ``on_time_i``
     - in
     - logic [15:0]
     - On-time limit
   * - ``tx_p``, ``tx_n``, ``tx_active``
     - out
     - logic [63:0], logic [63:0], logic
     - Ports, from flops with the asynchronous clear
   * - ``active_o``
     - out
     - logic
     - Copy of ``tx_active`` on the unit reset, for the sequencer and
       ``STATUS``
   * - ``evt_o``
     - out
     - ``kdb_tx_evt_t``
     - ``flag[FLAG_ON_TIME]`` only, other fields zero

Shadow set
  A write stores ``enable`` and ``delay`` of one element in the shadow set,
  in flops. The delay calculator writes only between a request and its
  ``done``, and the sequencer never starts in that window, so a write and
  a start never meet. The enable bits are reset, so a start before the
  first calculation drives nothing, and the delays are not.

Start
  ``ctrl_i.start`` pulses in cycle c with ``ctrl_i.waveform``. The unit
  copies the event's waveform, all 64 runs, into a register at the end of
  c, and every channel loads its shadow entry at the end of c + 1, so the
  waveform select never fans out to the channels in the same cycle. A
  channel with ``enable`` set and a waveform whose run 0 is not the end
  code becomes busy, and shows its first run at the ports in
  c + 3 + delay. Every other channel stays clamped and idle. A new start
  replaces whatever a channel still plays from the previous event.
  ``tx_active`` is high from c + 3 to c + 2 + max(delay + L) over the busy
  channels, aligned with the pulser outputs.

Playback
  Each channel holds its current run, as a level and the clocks left, and
  the run after it. Its own 64-to-1 multiplexer reads the run after that
  from the event's waveform register, at an index held in a flop, straight
  into the next-run register. A run of one clock therefore follows another
  without a gap, and each read is one stage. Past run 63 the read gives the
  end code.

Clamp
  While ``ctrl_i.clamp`` is high, every channel goes idle and the output
  flops load (0, 0) and ``tx_active`` 0, so the ports are clamped from the
  cycle after ``clamp`` rises. ``clamp`` wins over ``start`` in the same
  cycle. The sequencer raises ``clamp`` no earlier than the cycle of the
  start it must cancel plus 2, so a halt decided in c clamps before T_k.

Status
  ``status_o.idle`` is high when every channel is idle and ``active_o`` is
  low, so the ports are clamped in that cycle and stay clamped until the
  next start. ``active_o`` has the next value of ``tx_active`` but only the
  unit reset, so it changes at clock edges alone. It equals ``tx_active``
  except while ``clear_n`` holds the port low and in the cycle after the
  release. In a fault it falls when the sequencer's clamp reaches the unit.
  ``status_o.busy_error`` pulses in c + 1 when a channel's previous event
  still had clocks to count or play after cycle c, that is at ports cycle
  c + 3 or later. A channel on the last clock of its waveform in cycle c is
  not in error. Both status outputs are decoded from flops of the unit and
  are not registered themselves.

On-time limit
  Each busy channel counts the clocks it drives at a non-clamp level in the
  event. The limit of an event is ``on_time_i`` in cycle c + 1, so a write
  to ``ON_TIME`` during an event applies from the next one. The clock that
  would exceed the limit and every later clock of the event are clamped.
  ``flag[FLAG_ON_TIME]`` is high in the cycle in which the ports show the
  first clamped clock of a channel, once per channel and event, and
  channels that reach their limit in the same cycle give one pulse. A
  clamp in the cycle before that clock leaves the flag low.

Sequencer
~~~~~~~~~

``kdb_tx_sequencer #(CFG, ctrl_t, status_t, evt_t, fetch_req_t,
fetch_rsp_t, calc_req_t, calc_rsp_t, fire_ctrl_t, fire_status_t)``

.. list-table::
   :header-rows: 1
   :widths: 22 8 30 40

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``sync_master``
     - in
     - logic
     - Strap
   * - ``fault_i``
     - in
     - logic
     - Synchronized ``hv_fault`` level
   * - ``ctrl_i``, ``status_o``, ``evt_o``
     - in, out, out
     - ``kdb_tx_ctrl_t``, ``kdb_tx_seq_status_t``, ``kdb_tx_evt_t``
     - Register file
   * - ``fetch_req_o``, ``fetch_rsp_i``
     - out, in
     - ``kdb_tx_fetch_req_t``, ``kdb_tx_fetch_rsp_t``
     - Descriptor fetch
   * - ``calc_req_o``, ``calc_rsp_i``
     - out, in
     - ``kdb_tx_calc_req_t``, ``kdb_tx_calc_rsp_t``
     - Delay calculation
   * - ``wave_len_i``
     - in
     - logic [4][17]
     - Waveform lengths
   * - ``fire_ctrl_o``, ``fire_status_i``
     - out, in
     - ``kdb_tx_fire_ctrl_t``, ``kdb_tx_fire_status_t``
     - Fire unit
   * - ``sync_o``, ``sync_i``
     - out, in
     - logic [11:0]
     - Sync word ports, ``sync_o`` from a flop, ``sync_i`` registered
       inside
   * - ``ready_o``, ``ready_i``
     - out, in
     - logic
     - Ready ports, ``ready_o`` from a flop
   * - ``halt_o``, ``halt_i``
     - out, in
     - logic
     - Halt ports, ``halt_o`` from a flop that reset sets, ``halt_i``
       registered inside
   * - ``line_trigger_o``, ``line_event_o``
     - out
     - logic, logic [7:0]
     - Line trigger ports, from flops

The sequencer keeps the instance state of the specification and everything
that the specification times by T_k. Per event it fetches in c + 1 (or
P + 2 after a prepare word), checks the range in the cycle of
``fetch_rsp_i.valid`` and requests the calculation or halts in the next
cycle, takes
the waveform length of the descriptor's waveform from ``wave_len_i``, and
checks the overrun when ``calc_rsp_i.done`` arrives. The PRI timer counts
from the internal start, so the next start is exactly PRI clocks later. It
raises ``fire_ctrl_o.clamp`` two cycles after a halt that it decides
itself, and in the cycle after ``halt_i`` is high while it is active or
stopping, and keeps it high until the next ``run_set``.

The specification leaves some cycles to the design. The sequencer fixes
them as follows, and the unit test (``make test-tx-sequencer``) checks
them.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Cycle
   * - A word on the link in cycle x
     - Judged against the state of cycle x, acted on in x + 1
   * - ``ready_o`` after a prepare, start or stop word that the instance
       takes
     - Low from x + 1
   * - A range halt
     - The cycle after ``fetch_rsp_i.valid``, so that the event memory's
       output does not reach the halt logic and the counters in one cycle
   * - Delays ready and checked, or the overrun halt
     - The cycle after ``calc_rsp_i.done``, and ``ready_o`` one cycle later
   * - The end of a stop
     - The first cycle from x + 1 of the stop word in which
       ``fire_status_i.idle`` is high
   * - ``line_trigger_o`` after a halt in h
     - None from h + 2
   * - ``halt_i`` high in cycle j
     - Acted on in j + 1 if the instance was active or stopping in j
   * - A prepare word on a slave with ``ctrl_i.run`` low in x or x + 1
     - Refused, a ``sync`` halt in x + 1

The master checks for a stop only from the start word of the second frame,
so a run always plays its first frame. A flip pending at the first prepare
word takes effect at the end of the first frame. A slave that has halted
ignores sync words until the next ``run_set``, so a start word of the master
that reaches it one or two cycles after its halt neither halts it again nor
overwrites ``HALT_EVENT``.

Reset values
~~~~~~~~~~~~

Every unit resets its control state. In reset ``halt_o`` is 1, and every
other port output of the sequencer, and every event pulse, is 0. The fire
unit's output flops are held at 0 by ``clear_n``, which is low in reset, and
``active_o`` by the unit reset. The strap flops of the top level have no
reset.
The page RAMs and the shadow delay set hold data only and are not reset,
and nothing reads the shadow set before a calculation has written it,
because the sequencer starts an event only after its ``done``.
