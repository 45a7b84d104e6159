Transmit sync link model check
==============================

The links between transmit sequencer instances (the sync word,
``ready_out`` to ``ready_in`` and ``halt_out`` to ``halt_in``) are checked
by two Murphi models, explored exhaustively by the rumur model checker. The
models are written from the transmit sequencer specification alone and do
not read the RTL. They run outside CI.

You run them with::

   make BUILD=<folder> JOBS=2 model

The target needs the ``rumur`` package of the distribution and a C compiler.
It translates each model, builds the verifier with ``-O2 -mcx16``, runs it
for at most five minutes with ``JOBS`` threads, prints one ``pass`` or
``FAIL`` line per case and ends with ``N passed, N failed``. A case fails
on a violated invariant or assertion, a liveness violation, a cover that is
never reached, a tool error, an unreadable summary or the time limit. The
logs and the generated models are in ``<folder>/tx/model_check``.

Message model
-------------

``dv/tx/murphi/tx_sync.m`` is a master and two slaves, stepped together one
clock at a time. It holds, for every instance, the state of the
specification's Instance states section, ``CTRL.run``, the reset
synchronizer, the ``halt_out`` flop, the synchronized ``hv_fault`` level and
the clear of the outputs, the prepared event and its fetch, the internal
start and the three cycles to the ports, the halt clamp, and the event that
is at the ports. The master also holds the registered sync word, the
repeats left, the frame bit, the pending flip and the started frames.

The event memory has two pages of two events. Page 0 plays event 0 twice
and ends the frame after event 1, and page 1 is a one-event frame, so one
run has a repeat, a frame loop, an index wrap and a page flip. ``FRAMES`` is
0 or 1. In one of the two start states event 0 of page 1 is out of range.

In every cycle the host can do one of these on any instance: set
``CTRL.run``, clear it, write ``CMD.abort``, write ``CMD.flip`` (master
only), reset the instance alone, raise ``hv_fault`` or make the overrun
check fail. The last four, with a clear on an active slave, are limited to
one per trace. The ``sync-two-halts`` case allows two, the second at most
two cycles after the first halt. A word that the specification gives no
answer to in a state is an error of the model. An unexpected word on a
slave has an answer, a halt with the ``sync`` flag, and that halt is
modelled. A word that reaches an instance in its halt cycle, or while its
``halt_out`` is high, is ignored, except in the cycle in which a setting of
``CTRL.run`` re-arms it.

Timing that the link does not see is left open. The delays of a fetched
event become ready after any number of cycles, the PRI ends at any cycle
after every instance has its delays ready (at least 512 clocks leave room
for the 256 of the calculation), and each stopping instance goes idle at any
cycle after its last start has reached the ports.

Timeline model
--------------

``dv/tx/murphi/tx_timeline.m`` is the master and one slave in a running
frame, cycle by cycle, from the decision at T_k − 5 through the start word
at T_k − 4, the internal start at T_k − 3 and the fetch at T_k − 2 to the
ports at T_k. The PRI is shortened to 8 clocks, which keeps the window from
T_k − 6 to T_k + 1 exact. A flip pulse, a ``CTRL.run`` clear on the master,
an abort of either instance and a ``halt_in`` from a third instance each
arrive at most once, in any cycle. The only stalls and bypasses are those
that the specification states: a halt cancels a start issued in its own
cycle or later, and the master's choice sees a pulse that reaches the
sequencer in the same cycle.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 44 14 42

   * - Property
     - Model
     - Kind
   * - Every instance shows the start of the same event in the same cycle,
       or none does
     - both
     - invariant
   * - When a halt clamps one instance, no other instance drives
     - both
     - invariant
   * - Two instances at the ports show the same event and the same repeat
     - message
     - invariant
   * - Every active instance fetches the event that the master names, from
       the same page and in the same cycle
     - both
     - invariant
   * - No event reaches the ports three or more cycles after the first
       halt or reset of the run
     - message
     - invariant
   * - A stop word puts every instance into Stopping in the same cycle
     - message
     - invariant
   * - The page is in use from the start word on and the fetch uses it
     - timeline
     - invariant
   * - An abort cancels the starts of its own instance from w + 1 and
       clamps every instance from w + 4
     - timeline
     - invariant
   * - ``halt_in`` high in cycle j cancels starts from j + 1 and clamps from
       j + 2
     - timeline
     - invariant
   * - A flip lands at the first frame choice at or after its pulse
     - timeline
     - assertion
   * - The master never sends a word that its own state does not expect
     - both
     - assertion
   * - With no further host action, the link always reaches a start or
       rest (every instance idle or armed, nothing pending)
     - message
     - liveness
   * - With no further host action, armed and active instances always
       reach a start, unless one of them halts or goes idle
     - message
     - liveness

Instances in reset and an instance whose outputs are cleared by
``hv_fault`` are left out of the first three comparisons, because the
specification lets them clamp up to 3 cycles ahead of the others. Every
case also has covers, so a model that never reaches them fails. In the
message model they are a repeat, a flip and a stop at the ports, a reset
and an ``hv_fault`` while another instance plays an event, an internal
start on some instances only, and a word that a halted slave ignores. In the timeline model they are an abort next
to a start and a flip at the ports.

Decisions where the specification is silent
--------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - What the models do
   * - ``ready_out`` after a word
     - Low from the cycle after the word. The specification also says "by
       cycle P + 2", which the master's P + 3 rule allows as well.
   * - Master in Stopping
     - The master enters Stopping in the same cycle as the slaves, the
       cycle after its stop word.

The message model has no flags, only the halt and its cycle. A
``CTRL.run`` clear that reaches an armed slave in P + 1 shows the
difference. The model's slave is active from P + 1 and halts on the clear,
while the specification names the ``sync`` flag. Both halt in P + 1.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 34 12 18 14

   * - Case of ``make model``
     - Result
     - States
     - Seconds
   * - ``sync``
     - pass
     - 195,276
     - 66
   * - ``sync-two-halts``
     - pass
     - 237,190
     - 88
   * - ``timeline``
     - pass
     - 126,465
     - 1.0

The seconds are those of the verifier with two threads, on a machine that
other jobs were loading. Every case models the specification as it now
reads, with no rule switched. ``sync-two-halts`` is reduced to ``FRAMES``
0, no out-of-range event and a second disruption at most two cycles after
the first halt. Without the last limit it passed with 482,988 states in
178 seconds, too close to the five-minute limit.

Findings and changes
--------------------

The first run of the models found the faults below. The specification,
the sequencer and its unit test (``make test-tx-sequencer``) were changed
for each, and the models were then set to the new text.

A word reaches a halted slave
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A slave that halts in the cycle in which the master decides its next word
is idle with ``halt_out`` high when the word arrives one cycle later. As
first written, the specification halted it a second time with the ``sync``
flag, and ``FLAGS``, ``HALTS`` and ``HALT_EVENT`` reported a sync fault
that did not happen. The specification now lets a halted slave ignore
every word from its halt cycle until the setting of ``CTRL.run`` reaches
it (Errors, and the Sync word section), and the sequencer does the same.
The message model follows that text, and its cover shows that a halted
slave does ignore a word.

Two halts one cycle apart clamp apart
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An instance that halted for its own cause in cycle h clamped from h + 3. If
another instance halted in h − 1, its ``halt_out`` reached the first one in
cycle h, while the first one was halting and so no longer acted on
``halt_in``. Every other instance clamped from h + 2, and the first one a
cycle later. When h + 2 is T_k, its elements with delay 0 fired one clock
of event k alone. The shortest trace has the master aborted with
w + 1 = T_k − 3, so it does not start event k, and the slave aborted one
cycle later. A host that writes ``CMD.abort`` or clears ``CTRL.run`` on one
instance after another does exactly this.

The specification (Halts between instances) now has an active or stopping
instance that sees ``halt_in`` high in cycle j clamp from j + 2, also when
it halts for a cause of its own in j. The sequencer raises its clamp from
the registered ``halt_in`` whether or not it halts on it. The
``sync-two-halts`` and ``timeline`` cases both fail when the earlier rule
is put back. The unit test checks aborts on the master and the slave one
cycle apart in both orders, and ``CTRL.run`` cleared on two slaves one
cycle apart, with the first halt from T_k − 6 to T_k − 1.

A clear on an armed slave meets the first prepare word
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification did not say what happens when ``CTRL.run`` is cleared on
an armed slave in the cycle of the master's first prepare word. If the
slave goes idle and drops the word, the master stays active and waits for
``ready_in`` without end. A clear on the master cannot end that, because
the master reads ``CTRL.run`` only at a frame choice. The sequencer did
drop the word for a clear in the cycle of the word or the next. The
specification (Requests that meet) now lets the clear take effect first.
The word meets an idle slave, which halts with the ``sync`` flag, and every
other instance halts through ``halt_in``. The sequencer refuses the
prepare word when ``CTRL.run`` is low in either cycle.

A clear on an armed master meets its first prepare word
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The models let the master's choice see a host pulse of its own cycle, as
the stated limit for a clear (w at or before T_f − 6) requires. A clear
that reaches an armed master in the cycle in which it would see
``ready_in`` high and ``halt_in`` low therefore sends no word. The
specification now states this in Requests that meet, and Event timeline
places the prepare word in the cycle after that one. The sequencer already
behaved so, and its unit test now checks it.

Start counts can differ after a halt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A first halt in T_k − 4 or T_k − 3 cancels event k in the instances that
halt by T_k − 3, while the others still start it internally and count it in
``EVENTS`` before they clamp. No port shows the event, but ``EVENTS``,
``FRAMES_STARTED`` and ``HALT_EVENT`` then differ by one between
instances. The message model reaches this (its cover of an internal start
on some instances only), and the Errors section of the specification now
states it.

What is left out
----------------

* A fourth instance. A third slave adds no new ordering, because the slaves
  see the same word and the same ``halt_in``.
* APB timing, ``COMMIT`` and ``READBACK``, which the specification orders
  on one port.
* Two host actions in one cycle. Actions on different instances in
  consecutive cycles are covered, and the ``sync-two-halts`` case has two
  disruptions in one trace.
* In ``sync-two-halts``, a second disruption three or more cycles after
  the first halt, when every other active instance has halted through
  ``halt_in``, and a second one after a first that halted nothing.
* The delay values, the ``busy`` backstop, ``ON_TIME`` and the line
  trigger. An event is either permitted at the ports or clamped, and its
  natural end is not modelled except at a stop.
* Different descriptors or waveforms in different instances, which the
  specification excludes.
* Longer event lists, more repeats and ``FRAMES`` above 1, which repeat the
  same choices.
* In the timeline model, the first prepare, reset, ``hv_fault`` and the
  overrun check, which the message model covers.
