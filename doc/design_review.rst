Design review
=============

The plan of the slice was reviewed before design work by reviewers who had
only the requirements and the plan, and who worked concrete failing cases
through it. A second reading of the plan added four cases (7 to 10). Every
case below held for the plan and was fixed in the plan before the RTL was
written. The last column names the test that covers the case. Every one of
these tests runs in CI unless the row says otherwise, and every one passes
on the current RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A fixed hold-off of 512 samples wastes half the buffer. On a convex
       probe (R = 60 mm, 256 elements at 0.3 mm, centre beam, F = 1, k = 8,
       c = 1,400 m/s) the edge element turns on near n = 5,100 with
       Δ = 683, above the window top of about 505, so it is clamped for the
       whole line although the line's Δ range fits in 1,024 samples.
     - critical
     - The hold-off L is a static probe setting from 256 to 1,014 samples.
       The float64 geometric model is unclamped, so a clamped context that
       would otherwise be active counts as a miss.
     - Delay generator testbench, convex R = 60 mm and ±45° phased cases
       with a suitable L (``make test-delay``)
   * - 2
     - CIC integrators wrap, against "accumulators never wrap". A steady
       input at 1/8 full scale on an 18-bit mixer output takes the third
       integrator past 2^29 at sample 46 of every line.
     - critical
     - Integrators sized for the longest line (see case 10), with no-wrap
       assertions. The NCO phase is specified as an angle modulo 2^32.
     - Baseband unit test with 16,384 full-scale DC samples, assertions on
       (``make test-baseband``), and the top-level test of a 16,384-sample
       line of full-scale DC after mixing at k = 20 and 20 MHz, bit-exact
       against the model (``make test-top-dc``)
   * - 3
     - Owed FIFO termination beats have no bound. At k = 8, R = 2, four
       beams and back-to-back 256-sample lines with ``tready`` low, every
       line after the FIFO fills owes four termination beats with no room.
     - critical
     - One pending termination bit per beam outside the FIFO macro, written
       ahead of later beats when room appears. A line that starts while
       terminations are owed is dropped whole and counted.
     - Baseband unit overflow test and the top-level overflow test
       (``make test-baseband``, ``make test-top``)
   * - 4
     - A valid-only cascade can add different lines. If slice 0's push of
       line B is late, slice 0 continues line A while slices 1 to 3 start
       B, and the terminal emits B unmarked with a quarter of its aperture
       from A.
     - major
     - Cascade sideband of line tag, first-output flag and mark beside
       valid. A disagreeing upstream is treated as zero and flagged, and
       every slice ORs its errors into the mark.
     - Summation chain unit test with a mismatching upstream
       (``make test-sum``), the four-slice top-level test with a withheld
       descriptor (``make test-chain``, outside CI for its run time, run by
       ``make test-long``) and the reset of one slice in a chain of four
       layout slices (``make test-chain-reset``)
   * - 5
     - An early retrigger starves the next line's setup. Line A is
       triggered at sample 0 and line B at sample 30. A's constants hold
       the shadow set until A's first output, leaving B too few cycles.
     - major
     - A line aborted under the minimum depth is dropped whole and its
       context set goes to the new line, whose setup then has the whole
       hold-off.
     - Line sequencer unit test and top-level abort tests at 20 and 300
       samples (``make test-control``, ``make test-top``)
   * - 6
     - The delay invariant has no solution at D = 0. With the beam origin
       on an element, c = 0, D0 = 0 and E0 = −1, which breaks 0 ≤ E < 8D.
     - minor
     - E is signed and the invariant for D = 0 is E < 0. The window index
       at n = 0 is defined as the centre of the table.
     - Delay generator directed tests with c = 0 and c < 1/1024, invariant
       assertions on (``make test-delay``)
   * - 7
     - A trigger that starts no line (empty queue or full line table) lets
       the running line keep reading samples of the new transmit, unmarked,
       also when the trigger comes exactly at the end of the line.
     - major
     - Every trigger closes the running line's sample range, and aborts it
       if it is short of its depth, whether or not a new line starts.
     - Line sequencer unit test of a trigger with an empty queue
       (``make test-control``)
   * - 8
     - A line tag taken from the commit count modulo four never realigns.
       After one slice misses one commit, its tag differs on every later
       line, so half of the aperture is discarded until the chain is reset.
     - major
     - The tag is a line number that the host writes into each descriptor,
       the same in every slice. ``CTRL.flush`` discards stale descriptors.
     - Summation chain unit test with mismatching and matching tags
       (``make test-sum``)
   * - 9
     - With a hold-off below 256 samples, a line aborted under the minimum
       depth may already have sent output, and the new line's setup can
       get fewer cycles than it needs.
     - major
     - The minimum hold-off is 256 samples, the minimum depth, so a line
       short enough to be dropped has never started output and the next
       setup always has at least 256 periods.
     - Register test of the ``HOLDOFF`` range (``make test-control``)
   * - 10
     - The second CIC integrator is one bit too narrow. At k = 20 and a
       20 MHz demodulation frequency the NCO increment is 0 modulo 2^32,
       and a full-scale constant makes the second integrator reach
       N(N + 1)/2 times the input, above 2^27 for N = 16,384.
     - major
     - Integrators of input width + 14, + 28 and + 40 bits.
     - Baseband unit test of that case at depth 16,384 with no-wrap
       assertions (``make test-baseband``)

Transmit sequencer
------------------

The plan of the transmit sequencer was reviewed in the same way before its
RTL was written, with a hunt for faults in ordinary operation, at limits,
errors and mode changes, and against the budgets. Four of its five cases lie
in the links between instances, which are also model-checked
(``make model``, see :doc:`tx_model_check`). Every case below was fixed in the
plan. The tests named in the last column run in CI.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11
     - Start, stop and abort do not pass between instances. With RUN set
       on the master 400 cycles before the slaves, the master fires event 0
       with 64 of 256 elements and the slaves join one event late for the
       whole run, unflagged. Clearing RUN in either order fires a frame on
       the master alone or leaves a slave waiting for ever.
     - critical
     - Only the master walks the event list. Its sync word names the event
       to prepare, starts it and stops the run. Slaves arm on RUN and raise
       ``ready_out``, and the master's first prepare and start wait for
       every slave. ABORT, or RUN cleared on an active slave, is a halt
       that raises ``halt_out``.
     - Four instances with RUN set at different times, a stop at a frame
       end, an abort on one slave and aborts around a start
       (``make test-tx-chain``), and the message model of the sync link
       (``make model``, outside CI)
   * - 12
     - The overrun check comes too late and misses elements that are still
       counting. With 256 elements at 0.3 mm, a plane wave at 10° and
       1,540 m/s, the delay spread of 3,464 clocks exceeds a PRI of 2,000,
       so 42% of the aperture is still counting at the next start and
       never fires, unflagged.
     - major
     - Before an event fires, its largest delay plus the waveform length
       must fit its PRI, else the instance halts hundreds of cycles before
       the start and ``halt_out`` stops the others. A channel that would
       still count or play at the next start halts as a backstop.
     - The overrun geometry on four instances, which halts before the event
       and fires no element, and the backstop with a slave holding another
       PRI and waveform (``make test-tx-errors``)
   * - 13
     - Descriptor commits while running cannot land at the same event in
       every instance. A one-event frame repeats at PRI 512 while the host
       commits a new focus to each instance in turn, so one event fires
       with two focuses across the probe.
     - major
     - Two event pages, one macro each. The page in use is read-only while
       running. The host writes the other page and asks the master for a
       flip, which it applies at a frame start and names in its sync word,
       so every instance changes page at the same event.
     - Four instances with the other page rewritten while running and
       flipped, and a commit to the page in use answering ``pslverr``
       (``make test-tx-chain``)
   * - 14
     - ``halt_out`` is low during reset. A slave reset alone in mid-traffic
       stops its elements while the others keep firing, and after release
       it ignores the sync, so a quarter of the aperture is missing from
       every later event, unflagged.
     - major
     - ``halt_out`` is set by reset and drops in the first clock after the
       release, so an instance in reset halts the others, and the master
       does not start while ``halt_in`` is high.
     - Four instances with one slave reset alone and then the master reset
       alone in mid-traffic, with an access in the first cycle after each
       reset (``make test-tx-chain``)
   * - 15
     - The fault clamp needs the clock. A fault edge just before a clock
       edge can resolve late in the synchronizer and clamp at the fourth
       edge, with the clock stopped a positive level is never clamped, and
       clearing the flag with the fault still high fires again.
     - major
     - ``hv_fault`` asserts the asynchronous clear of the pulser flops and
       ``tx_active`` directly, released synchronously after the
       synchronized level drops. The synchronized copy halts the instance,
       the flag stays set while the level is high, and RUN is refused then.
     - ``hv_fault`` raised between clock edges and with the clock held,
       a restart refused while it is high (``make test-tx-safety``), and the
       clamp wrapper's own test (``make test-tx-fault``)

Color-flow processor
--------------------

The plan of the color-flow processor was reviewed in the same way before its
RTL was written, by a reviewer who had the requirements, the plan and the
slice's output stream section. Every case below was fixed in the plan. The
tests named in the last column run in CI unless the row says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - A firing lost whole shifts every later ensemble, and RUN set again on
       a live stream does not realign. With L = 2, B = 4 and N = 8, a late
       descriptor makes the slice commit no line for firing (3, 1), so
       firing (4, 0) is stored as (3, 1) and every slow-time vector mixes
       two line positions from then on, unflagged. RUN set on a live stream
       starts at line position 0 only one time in L.
     - major
     - RUN is set only while no line is in flight, before the transmit
       sequence starts. The slice flags every error that loses a line, and
       the specification states the recovery: stop the sequence, drain,
       set RUN again.
     - A lost firing followed by stop, drain and re-arm with the next
       ensembles bit-exact, and the stream armed while quiet with the first
       ensemble bit-exact (``make test-cf-errors``)
   * - 17
     - Rounding y to the input's scale misses the velocity target at low
       power. At M = 2 and W = 1, with flow at 2^10 LSB² under strong
       clutter, the rounding of y gives about 13 mrad of phase error
       against a bound of 1.5 mrad.
     - major
     - y keeps six fraction bits (28 bits), R0 and R1 are widened, and
       their products are built from limbs.
     - The estimate test over 1,000 ensembles, whose M = 2, W = 1 gates at
       the power floor all meet the bound (``make test-cf-accuracy``, which
       still fails on gates of high variance, see the known issues), and
       the throughput test's settings bit-exact against the model
       (``make test-cf-throughput``)
   * - 18
     - The window tail of an ensemble's last line waits for the next
       ensemble. With N = 16, B = 4, L = 1, D = 256 and W = 5, gates 254 and
       255 of slot 3 and its ``tlast`` leave only when another ensemble is
       read, never after the last one, and a RUN clear never reaches idle.
     - critical
     - Each line's tail is emitted at that line's end. The reader leaves
       ⌈(W−1)/2⌉ gate slots free at the end of every line.
     - Every beat of the fourth of four back-to-back ensembles
       (``make test-cf-throughput``), a RUN clear after one ensemble
       reaching idle with all its beats out (``make test-cf-errors``), and
       the tail of a line with nothing after it in the autocorrelation
       unit test (``make test-cf-autocorr``)
   * - 19
     - A long line's fault arrives after its ensemble has closed. With
       N = 2, L = 1, B = 1 and D = 8, the round-1 line has nine beats. Beat 7
       closes the firing and hands the buffer over, and beat 8 then matches
       two rows of the error table, so the fault bit has no defined place.
     - major
     - A beam line ends at its ``tlast``. Beats after the D-th are not
       written and set the slot's fault bit, which is final before the
       firing closes.
     - A long line in the last firing of an ensemble, bit-exact with the
       fault flag on that slot (``make test-cf-errors``, and the ingest
       unit test ``make test-cf-ingest``)
   * - 20
     - A filter page is released with its buffer while the lanes still use
       it. Ensemble k runs on page 0 with the select already on page 1. The
       buffer is freed at the last read, a write to page 0 is accepted one
       cycle later, and the last gate of ensemble k is filtered with a
       changed column.
     - major
     - A page stays in use until the clutter lanes have taken its last
       column for the ensemble's last gate.
     - Page writes in the cycles before and after the release, checking
       ``pslverr`` and bit-exact output (``make test-cf-errors``), the
       clutter filter's unit test with the page changed at once after its
       release (``make test-cf-clutter``), and the proof that a page in
       use is never written (``make formal``)
