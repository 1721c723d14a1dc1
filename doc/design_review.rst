Design review
=============

The plan of the switch was reviewed before design work by reviewers who had
only the requirements and the plan, and a second time by reading the plan
against the requirements. Each row below is a case that broke the plan, its
severity, the fix taken or the reason for none, and the test or run that
covers it. CI runs the whole top-level list of the 8-port build (MIN8, in
Verilator) and a subset in the other builds (``doc/flow.rst``, CI). A
top-level test named below that the list runs in MIN8 runs in CI there, and
a row names the other builds whose CI subset holds it. The fabric tests
(``fab_``, ``perf_fenced``) and ``perf_filter_rate`` have no MIN8 run, so
their rows name every build where CI runs them. In CI the 32-port corner
runs its tests outside the filter with a 16K-entry filter, and ``coh_flows``
with the 512K-entry filter. ``make dv-test-full`` runs every test in every
build. The unit tests named below run in CI, those of the fabric element at
two VCs (``fab2_``), the whole fabric (``fab16_``) and 13 of the 17 tests of
the 8-port slice core (``sf8_``) in the coverage part's Verilator builds and
the others in the simulator. ``make model`` runs outside CI.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Every ordering entry of a port is taken by request domains to a
       stalled home. An ordered posted write then blocks the snoop response
       the home needs behind it, or an unpinned message of a domain overtakes
       an earlier one on another egress.
     - high
     - Ordering entries are split per class (4 request, 4 data). An ordered
       message with no free entry waits unrouted in a per-class pre-route
       queue, which later ordered messages of that class join.
     - unit tests ``ing16_order`` and ``ing8_order`` (wait queues with
       every entry of a class live, release into a changed table,
       pins off the table); top-level ``order_full``, ``order_pin``,
       ``order_random`` and ``route_update`` (CI: MIN8, ``order_random``
       also in coherent, ``order_pin`` and ``order_full`` also in the
       16-port multistage build)
   * - DR-2
     - A domain pinned through a middle element has one message inside it and
       one still queued when the element is fenced. The queued one may not
       enter and the count never drains.
     - high
     - Two counts per entry: routed and not departed (pins the egress), and
       granted into the first stage and not departed (pins the middle path).
       The first stage offers a pinned head only its own path and waits
       while that path is fenced, and grants nothing onto a fenced path.
     - ordering half: unit tests ``ing16_order`` and ``ing8_order`` check
       ``pinned`` and ``path`` of every offered head against their model;
       fence half: top-level ``fab_fence_stuck`` fences each middle element
       while a blocked egress holds ordered domains inside it and more wait
       behind it, and ``fab_fence_each`` fences each in turn under ordered
       random traffic (CI: both in the 16-port multistage build; pooling and
       the 32-port corner in ``make dv-test-full`` only); the whole-fabric
       unit test ``fab16_fence``
   * - DR-3
     - A read completes at the home's ingress and its tracker entry closes
       while the data still waits in the requester's egress. A later snoop
       overtakes it, and the requester installs a stale line.
     - high
     - The egress reports Complete when the completion's tail leaves on the
       requester's tx (``depart_o`` of the egress). Agents apply arrivals in
       link order across classes.
     - message model; top-level tests ``coh_complete_before_tx`` and
       ``coh_snoop_overtakes_read_data``
   * - DR-4
     - The filter is reset or loses a back-invalidate while agents still hold
       lines, and a later snoop misses a holder.
     - high
     - Broadcast mode is the reset state, keeps allocating, and is left only
       by software. A back-invalidate timeout enters it. Back-invalidates
       carry an entry index and generation.
     - top-level tests ``coh_broadcast``, ``coh_reset``, ``coh_ecc``,
       ``coh_bi_generation_alias`` and ``coh_timeout``, with the sharer-bit
       check at every ``RSP_FLT`` (CI: MIN8; coherent and the 32-port
       corner in ``make dv-test-full`` only); unit tests ``sf16_ecc``,
       ``sf8_ecc``, ``sf16_timeout``, ``sf8_timeout``, ``sf16_bcast`` and
       ``sf8_bcast``
   * - DR-5
     - A held read times out at its queue head while the slice still owns it,
       or an ordered message is discarded after routing and its domain count
       never drains.
     - high
     - Held heads are exempt from the head timeout, releases carry slot and
       generation, and every discard of a routed ordered message decrements
       its entry.
     - ordering half: unit tests ``ing16_timeout`` and ``ing8_timeout`` time
       out ordered heads while the tracker counts are checked by assertion
       (no underflow, no overflow); top-level ``order_timeout`` (discards
       repeated past the entry count, then a route write moves every
       domain), ``order_link_cut``, ``err_timeout`` and ``link_reset``
       (CI: MIN8, ``link_reset`` also in the 16-port multistage build).
       Ingress side of
       the slice half: unit tests ``ing16_slice`` and ``ing16_timeout``
       (held messages are outside the VOQs, so a head timeout of two ticks
       never discards them; stale verdicts with random slot and generation
       are ignored); the slice side comes with the slices
   * - DR-6
     - At 8 ports with one data VC, an error completion from the turnaround
       queue is sent on the data VC between the header and payload of another
       message.
     - medium
     - A generated message takes only a VC with no message open on tx.
     - top-level test ``contiguity`` at 8 ports, and the contiguity check
       in every test
   * - DR-7
     - The middle-stage wiring sends traffic to the wrong output element at 16
       ports and overloads an element at 24.
     - medium
     - Wiring given for E elements and 8/E planes. Multistage sizes are 16
       and 32 only, and ``FABRIC = 1`` at any other port count stops
       elaboration.
     - top-level ``fab_all_pairs``: every pair takes each of its eight
       paths, seen by a monitor on the element inputs, unfenced and with each
       middle element fenced (CI: the 16-port multistage build; pooling and
       the 32-port corner in ``make dv-test-full`` only). Its checks pass.
       The whole-fabric unit test ``fab16_pairs`` also runs in CI
   * - DR-8
     - Output arbitration by class and age makes every output grant the same
       oldest input, so one iteration matches about 64% of a 16 x 16 switch.
     - high
     - Each input offers one head per cycle, round robin over outputs, and
       each output grants among its offers by class, round robin within a
       class, so no grant is wasted. Strict class levels with iSLIP accept
       pointers reached only about 70% in a unit run, because every output
       granted the one input with data for it. Age fairness only through the
       age-limit override.
     - top-level ``perf_throughput`` (CI: MIN8, coherent and pooling),
       which measured 83.9% in the coherent build in the last CI run
       (``make test``);
       allocator unit tests ``alloc8_*``, ``alloc16_*`` and ``alloc32_*``
   * - DR-9
     - In the first stage every input picks the same path with most credit,
       and the argmax feeding the allocator does not fit 2.5 ns. The RAM read
       after the grant leaves no latency margin.
     - high
     - Unordered heads request every non-fenced path above a credit threshold.
       In the flat fabric the grant drives the buffer read address in its own
       cycle, so no bypass register is needed for the 5-cycle latency. The
       fabric elements take a message in its tail's arrival cycle and keep a
       bypass register for a single flit granted then, so each adds two
       cycles.
     - zero-load latency, saturation and fenced-load tests
       ``perf_latency``, ``perf_throughput`` and ``perf_fenced`` (CI:
       pooling, the first two also in coherent and MIN8), which measured
       10 cycles, 83.0% and 80.2% of the unfenced load in the pooling build
       in the last CI run (``make test``), with the first stage's head pick
       registered. At the pooling build's sizes the first stage alone meets
       2.5 ns by 53 ps by the layout estimate and misses it by 23 ps with
       estimated wires (``make synth SYNTH_TOP=csw_fab_first
       SYNTH_PARAMS="BUF_DEPTH=48 REQ_KEEP=10"``), a listed known issue
   * - DR-10
     - A caching read holds its tracker entry for over 110 cycles, so 56
       entries carry only half a lookup per bank per cycle.
     - high
     - 192 tracker entries per slice (64 kept for snoops and
       back-invalidates) and a 64-entry pending table.
     - unit tests ``sf16_rate`` and ``sf8_rate`` (one Lookup accepted per
       cycle); top-level ``perf_filter_rate`` (CI: coherent; the 32-port
       corner in ``make dv-test-full`` only), which counts pipeline passes
       per bank per cycle on caching reads with their whole flow, each home
       answering 40 cycles after a message reaches it, and Lookups per bank
       per cycle on a burst of Lookups alone. A read with no sharer passes
       the pipeline three times (Lookup, Snoop, Complete). Both figures are
       1.00 per bank per cycle, 0.33 reads on whole flows (``make top-test
       TEST=perf_filter_rate BUILD=coherent SEED=78``). Before the slice's
       write buffers it measured 0.82 passes, and the same with no home
       latency, so the tracker size does not limit it.
   * - DR-11
     - A port without credit holds the multicast window, and a snoop for
       another port waits on it.
     - high
     - A pending bit per (egress port, tracker entry) and a round-robin copy
       engine over ports with room.
     - top-level test ``coh_zero_credit`` (CI: MIN8 and coherent)
   * - DR-12
     - One reserved flit per VC lets requests to a stalled home fill the
       shared buffer, and responses then move one flit per round trip.
     - high
     - Three credit pools: dedicated, a 32-flit protected pool for snoop,
       response and data, and a general pool.
     - ingress unit tests (every pool exhausted, requests refused the
       protected pool); top-level ``protected_pool`` (every port floods a
       home that takes no requests; at least 33 snoop, response and data
       flits per 40-cycle round trip reach it; CI: MIN8, coherent, the
       16-port multistage build and the 32-port corner, pooling in ``make
       dv-test-full`` only). In the
       multistage builds it also needed the first stage to take turns
       between data and responses (``doc/fabric.rst``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A read's data waits for credit on the requester's link while an I/O
       write's snoop is copied to the requester, which answers invalid and
       then installs the old data.
     - high
     - Once a read's own home snoop has been processed, other snoops on its
       line park until the read's Complete (``coherence.rst``).
     - message model; top-level ``coh_snoop_overtakes_read_data``
   * - R2-2
     - With one data VC, two inputs each lock the other's egress data VC with
       a header whose payload has no credit, and data stops.
     - high
     - A message is offered to the allocator only once all its flits are
       buffered, the allocator reserves egress buffer space for all of them,
       and the egress starts a message on tx only with credit for all its
       flits.
     - ingress unit tests (only whole messages are offered), the tx check
       in every top-level test that a message starts with credit for all its
       flits, and the random tests at 8 ports with one VC per class
   * - R2-3
     - The switch alone is reset, or the two dies leave reset at different
       times, and credits granted into a reset end are lost for good.
     - high
     - A ready level in each direction of every link. Counters stay at zero
       and nothing is granted until both are high, and either falling starts
       over.
     - top-level tests ``link_reset`` (a partner reset alone in mid-traffic)
       and ``link_stagger`` (the two ends leave reset at different times)
   * - R2-4
     - Caching reads held in their output queues either deadlock across two
       slices or complete one per slice round trip.
     - high
     - Lookups are sent on arrival, and a caching read joins its output queue
       on release (``coherence.rst``).
     - top-level ``coh_flows`` and ``coh_random`` (CI: MIN8 and coherent,
       ``coh_flows`` also in the 32-port corner with its 512K-entry filter)
       and ``perf_filter_rate`` (CI: coherent)
   * - R2-5
     - A tracker entry expires after an agent stops answering, and the home
       and the requester wait forever.
     - high
     - On expiry the home gets an error snoop response for the missing
       agents, or the requester an error completion (``coherence.rst``).
     - top-level ``coh_timeout`` (CI: MIN8; coherent and the 32-port corner
       in ``make dv-test-full`` only); unit tests
       ``sf16_timeout``, ``sf8_timeout`` and ``sf16_timeout_bound``

Protocol models
---------------

The Murphi models of ``coherence.rst`` found these cases in the plan. Each
changed the coherence specification. PM-1 to PM-5 each have a directed case
in ``dv/tests/cases``, run by the top-level test of the same name, and PM-6
is checked by the model alone.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PM-1
     - A late Count of ``RSP_I`` clears the sharer bit of a reader that was
       released before it arrived.
     - high
     - Whether ``RSP_I`` clears the bit is decided when the snoop is
       processed (keep mask).
     - ``make model`` (io_read cut), ``coh_count_after_release``
   * - PM-2
     - An agent re-reads a line after ``RSP_I`` and is released before its
       own Count, which then clears its new bit.
     - high
     - A Lookup waits while an entry on its line expects a response from the
       same agent.
     - ``make model`` (io_read cut), ``coh_lookup_before_own_count``
   * - PM-3
     - A back-invalidate times out and a one-bit generation lets a stale
       ``BI_RSP`` count for the next one on the same entry.
     - high
     - An expired back-invalidate entry stays allocated until it drains.
     - ``make model`` (timeout cut), ``coh_bi_generation_alias``
   * - PM-4
     - Two Lookups allocated from the read-stage snapshot get one tracker
       entry.
     - high
     - Tracker and pending table are searched and allocated in the decide
       stage.
     - ``make model`` (pipeline), ``coh_pipe_tracker_alloc``
   * - PM-5
     - Lookups in flight overflow the pending table.
     - medium
     - A Lookup reserves a pending entry when it is arbitrated.
     - ``make model`` (pipeline), ``coh_pipe_pending_overflow``
   * - PM-6
     - A timed-out snoop copy still in an egress queue is answered late, and
       its dirty data races the next transaction.
     - high
     - Copies can be cancelled until they leave on the link.
     - ``make model`` (timeout cut)

Review of the per-slice Lookup outputs and the write buffers
------------------------------------------------------------

A fresh review of the per-slice Lookup outputs of the ports and of the
sub-bank write buffers was run from the requirements and the changed
sections of ``interface.rst``, ``ingress.rst``, ``slice.rst`` and
``coherence.rst``. It read no RTL and ran no test. It found no case of data
loss, coherence loss or hang.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - Ten Lookups of one agent to sets 0, 2, ... 18 of one slice (all in
       sub-bank 0, each a miss into a free way), then ``SF_CTRL.init``. When
       the pipeline is empty the write buffer still holds four rows, which,
       written after the sweep has passed them, come back valid with the
       agent's sharer bit set, so a later snoop makes an unexpected copy.
     - medium
     - the core already waited for its write buffers before the sweep, and
       ``interface.rst`` (Filter sweep) and ``coherence.rst`` (Filter
       pipeline) now state it: no slice takes an operation from the second
       cycle after the write, and the operations taken before it finish and
       write their rows first
     - unit ``sweep_buffered`` (sf8, sf16) and top-level
       ``coh_init_buffered`` (CI: MIN8; coherent in ``dv-test-full``)
   * - R3-2
     - A conflict-free stream whose sets all fall in one sub-bank (lines 0,
       1, 2, 3, 8, 9, 10, 11, 16, ... over the four slices) needs a read and
       a write of a one-port sub-bank for every Lookup, so it runs at about
       half a Lookup per bank per cycle.
     - medium
     - none; ``interface.rst`` (Performance) defines a conflict-free stream
       with alternating sub-banks, and this stream is listed with its
       figure, 0.50 Lookups per bank per cycle (0.93 passes on whole reads),
       in the known issues; four sub-banks a bank would remove it
     - ``perf_filter_rate_onesub`` (CI: coherent, figure only)
   * - R3-3
     - The pipeline model holds at most one row in a write buffer, so a full
       buffer holding a read and the forced drain are not model-checked.
     - medium
     - none; ``coherence.rst`` (Models) says what the model leaves out, the
       sweep included, and a trial with two buffered rows could not fail
       because one row drains before the pipeline empties
     - ``sweep_buffered`` and the ``ReadHeldAtMostFour`` assertion in
       simulation
   * - R3-4
     - With a full write buffer a Lookup's read is held up to three cycles
       in a row, so its release comes at t+7, not the t+4 that
       ``slice.rst`` stated as exact.
     - low
     - ``slice.rst`` gives t+4 with no hold and one cycle more per held
       cycle, at most four, so t+8 at the latest
     - assertion ``ReadHeldAtMostFour`` of the slice core in every run
   * - R3-5
     - A bit flip injected in the RAM model while the set's newer row waits
       in the write buffer is overwritten by the drain, so an ECC test can
       miss its expected error.
     - low
     - ``slice.rst`` (Error injection) says that a flip made while a row of
       the set waits in a buffer, or while an operation of the set is in
       the pipeline, is lost without an error, and that a sweep overwrites
       every flip
     - unit ``ecc`` and top-level ``coh_ecc`` (CI: MIN8), which flip while
       the core is idle
   * - R3-6
     - With slice 0's Lookup queue full, an ordered read of domain D1 to
       slice 0 is held, a posted write of D1 joins the wait queue, and an
       ordered read of domain D2 to slice 1 joins the same class queue
       behind it, so its Lookup waits for the first read's.
     - low
     - intended (the wait queue is per class); ``interface.rst`` (Waiting
       for a tracker entry) now states it with this example
     - top-level ``order_held_read`` (CI: MIN8) and ``order_random`` (CI:
       MIN8 and coherent)
   * - R3-7
     - Text left over from before the change: the ingress document named a
       third Lookup list, the update queue's ready rule named only the
       pipeline and not the buffered sets, and the type of the per-slice
       Lookup output was not given. The wait-queue join and release rules
       left the held-read case to another paragraph.
     - low
     - text corrected in ``slice.rst``, ``interface.rst`` and
       ``ingress.rst``
     - none (text)
   * - R3-8
     - The specification did not say whether retried and timeout operations
       start while the filter sweeps, which takes 1,024 cycles at 128K
       entries.
     - low
     - ``interface.rst`` (Filter sweep): no operation starts during a
       sweep, retries and timeouts included, so a timeout can come up to
       the sweep's length late; the RTL already worked this way
     - unit ``sweep_timeout`` (sf8, sf16)

Faults found after the per-slice Lookup outputs
-----------------------------------------------

These cases were found by reading the RTL, the tests and the known issues
after the per-slice Lookup outputs and the fabric queue caps were in, by
the allocator proofs, and by new top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L-1
     - 32-port corner: a home stalls its requests and data credits while
       its tracker entries are full, and a data write from the port beside
       it waits more than 300 cycles. The write sits in a middle element's
       queue for (data, element output) behind the stalled home's data,
       although data is always sinkable at its own port.
     - high
     - every element buffer queues by (class, egress port) and offers
       each output the ports whose downstream queue is open, in round-robin
       order (``fabric.rst``, Element buffers)
     - ``order_full`` (CI: 16 ports multistage; the 32-port corner in
       ``dv-test-full``)
   * - L-2
     - Pooling build, one port takes no request: a held request at the
       head of a middle element's queue toward the held port's output
       element holds back the requests to its other seven ports (0.17
       request flits per cycle on port 30, against 0.4). With 24 requests a
       port to the held port in the 16-port multistage build, request
       delivery to every port stopped.
     - high
     - the queues of L-1; ``interface.rst`` (Performance) states what a
       destination that takes no request may hold up
     - ``fab_blocked_home`` and ``fab_blocked_deep`` (CI: 16 ports
       multistage; pooling in ``dv-test-full``)
   * - L-3
     - 3x3 allocator: an input's aged pair at output 0 waits without bound
       while its other pair at output 2 drops in and out of the aged level
       in step with output 0's pointer (``csw_alloc.free3``, 14 cycles).
     - high
     - the aged pointer of an input stays on an output that refused its
       aged request, so a pair that stays aged and eligible is granted
       within ``NUM_IN * NUM_OUT`` cycles (``allocator.rst``, Waiting
       bounds)
     - ``make formal`` ``csw_alloc.free3`` and ``free4``, unbounded; unit
       ``alloc8_starve``, ``alloc16_starve``, ``alloc32_starve``
   * - L-4
     - A data backlog on one (input, output) pair of the flat allocator or
       of an element holds that pair's responses until it drains or the
       age override fires, since data and response share a grant level.
     - medium
     - a turn flag per pair, so a response waits behind at most one data
       message of its pair
     - unit ``alloc8_turn``, ``alloc16_turn``, ``alloc32_turn``
   * - L-5
     - An aged pair whose input and output are kept busy out of step by
       other pairs' five-flit messages is never eligible, and waits as
       long as that traffic lasts (490 cycles in the unit test).
     - high
     - an aged pair that is not granted reserves its input and output in
       registers, and from the next cycle they take no message of another
       pair; the grant sees one hold flag per pair. Bound NUM_OUT x
       MAX_MSG_FLITS x (NUM_IN + 1) cycles (``allocator.rst``,
       Reservations)
     - unit ``alloc8_busy``, ``alloc16_busy``, ``alloc32_busy``; proofs
       ``csw_alloc.reserve2`` (CI) and ``csw_alloc_reserve.reserve3``
       (``make formal-full``), both unbounded; the bound is also checked in
       every top-level test
   * - L-6
     - An ordered domain is pinned to a port whose partner keeps its link
       up and returns no credit. Its messages wait in the egress forever,
       the domain never drains, later ordered requests of the rx port's
       class wait unrouted, and nothing is logged.
     - high
     - credit-stall timeout ``CRD_TIMEOUT`` with ``CRD_STALLED``: the port
       discards what reaches it, answers requests and snoops with error
       responses on their arrival ports, logs error type 9, and comes back
       through its link (``interface.rst``, Errors)
     - ``order_credit_stall`` (CI: MIN8; coherent and pooling in
       ``dv-test-full``); unit ``egr8_stall``
   * - L-7
     - The filter-rate window counted passes that began outside it, so a
       rate of 1.02 passes per bank per cycle was reported.
     - low
     - a window per bank that opens 300 cycles after its first pass and
       closes 300 cycles before its last, counting passes that start in it
     - ``perf_filter_rate`` (CI: coherent; the 32-port corner in
       ``dv-test-full``) and ``perf_filter_rate_nosharer``
       (``dv-test-full``)
   * - L-8
     - A reservation held for an aged request with no room would keep the
       snoops and responses of other inputs off that output, while the home
       waits for those snoops before it takes more requests.
     - high
     - a reservation ends in the first cycle in which its input and output
       are both free and its aged heads have no room
     - unit ``alloc*_aged`` and ``alloc*_credit`` check every grant against
       the model; no directed test
   * - L-9
     - The first bound given for reservations, NUM_OUT x (5 x NUM_IN + 1),
       was wrong: a reserving input granted at a lower level leaves the
       output's aged-level pointer in place (a 95-cycle trace at 3x3).
     - medium
     - bound corrected to NUM_OUT x MAX_MSG_FLITS x (NUM_IN + 1)
     - ``csw_alloc_reserve.reserve3``
   * - L-10
     - Coherent build: a data message that must wait for a tracker entry is
       still being received when an ordered header of the same port and
       class arrives on another VC. The ingress counted the wait queue busy
       and made that header wait as well, so it was routed only after its
       own tail: afresh by a route entry written meanwhile, or by the table
       after its pinned domain had drained (``order_random`` seed 2095).
     - medium
     - the wait queue counts as busy only while it holds a whole message,
       as ``interface.rst`` (Waiting for a tracker entry) says
     - ``order_partial_header`` (CI: coherent). With the fix reversed in a
       copy of the RTL (a deliberate test fault), ``make top-test
       TEST=order_partial_header BUILD=coherent SEED=52`` fails with four
       errors, from the reference model and the test: the pinned domain's
       message left on port 2, the rewritten entry's port, instead of its
       domain's port 6, and the new domain's message on port 2 instead of
       port 7 (the same with seeds 53 and 54). It passes on the product
       with seeds 52 to 55

Review of the fabric queues, turns and first-stage pick
-------------------------------------------------------

A fresh review of the multistage fabric was run from the requirements and
the changed sections of ``fabric.rst``, ``interface.rst`` and
``allocator.rst``: the queue caps, the data and response turns, the
registered first-stage pick and the queues per (class, egress port). It read
no RTL and ran no test.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F-1
     - Port 24 takes no request, so an ordered request of domain 5 from
       port 3 stays in flight on path 2 and the next one of domain 5 is
       pinned to path 2. ``FENCE`` bit 2 is then set. If a fenced path
       counted as open, the registered pick would keep that head, and every
       request of port 3 would wait for its head timeout.
     - high
     - the first stage already counted a fenced path, or one at its queue
       caps, as closed, so the pinned head leaves the pick; ``fabric.rst``
       (Stage one) now says so
     - ``fab_fence_stuck`` (CI: 16 ports multistage)
   * - F-2
     - Ordered requests of one rx port fill its request tracker entries
       with domains to a port that takes no request, and a later ordered
       request to another port waits in the class wait queue, against the
       Performance text that nothing accepted for another destination waits.
     - medium
     - ``interface.rst`` (Performance) names these requests as the third
       thing a blocked destination may hold up
     - none (text)
   * - F-3
     - An idle middle element reads empty. ``FENCE`` is written in cycle w,
       the first stage still grants onto it in w+1, and a ``FENCE_EMPTY``
       read in w+2 returns 1 while the flit arrives in w+3.
     - medium
     - the empty bit is cleared in the first cycle of a new fence
     - ``fab_fence_regs``, ``fab_fence_each`` and ``fab_fence_cycle``
       (CI: all three in 16 ports multistage). ``fab_fence_cycle`` reads the
       bit in every cycle after the write. With that clear removed from a copy
       of the RTL (a deliberate test fault, ``empty_o`` taken straight from
       the registered bit), ``make top-test TEST=fab_fence_cycle BUILD=ms16
       SEED=49`` failed with 9 errors, the first in round 1: fence written
       in cycle 1136, bit read set in 1138, a flit into the element in 1139
   * - F-4
     - ``interface.rst`` (Where requests meet) promised a bound for every
       aged head while ``AGE_LIMIT`` is not 0, which the allocator does not
       give to a head whose input and output stay busy out of step.
     - medium
     - the text gives the bound for a head that stays eligible, and since
       the reservations of row L-5 also for one kept busy out of step in the
       flat crossbar, and in the first stage for a pinned head (row F-9)
     - unit ``alloc8_busy``, ``alloc16_busy``, ``alloc32_busy`` and
       ``fab16_busy``
   * - F-5
     - A fenced element holds request flits for a slow port whose queue
       downstream sits at its cap, so it empties after about 1,300 cycles,
       past the 528-cycle bound.
     - low
     - ``fabric.rst`` and ``interface.rst`` state the bound under room and
       downstream queues below their caps
     - none (text)
   * - F-6
     - ``fabric.rst`` gave one port's queues at most 20 flits and the data
       credit loop 10 flits, ignoring the grant seen two cycles late and a
       five-flit message's tail.
     - low
     - figures corrected (24 flits, the others keep at least 16 of 40)
     - ``perf_throughput`` (CI: pooling)
   * - F-7
     - ``interface.rst`` (Ordering domains) said a fenced element holds a
       domain back only until its messages inside have left, while the path
       stays pinned until they leave their egress.
     - low
     - text corrected to what the ingress does
     - none (text)
   * - F-8
     - The pooling latency of 10 cycles has no cycle to spare, and a middle
       element alone missed 2.5 ns by 543 ps (731 ps with estimated wires),
       from its input link through the offer of an arriving message and the
       grant into its queue registers.
     - low
     - an arriving message is offered beside the round-robin pick, queue
       next states are formed from registers with the grant's valid bit
       last, the link write does not wait for the grant, and ``AGE_LIMIT``
       and the aged flags are registered in every input: +13 ps by the
       layout estimate and -229 ps with estimated wires, latency still 10
       cycles (``make synth SYNTH_TOP=csw_fab_elem SYNTH_PARAMS=NUM_DEST=32``);
       no margin, listed in the known issues
     - ``perf_latency`` (CI: pooling), the fabric unit tests
   * - F-9
     - An aged ordered head in the first stage, pinned to a path that other
       inputs keep busy with five-flit messages while its own input streams
       five-flit messages to another port one cycle out of step, is never
       eligible: the first stage keeps its own busy windows and has no
       reservation like the allocator's (the L-5 case).
     - medium
     - stage one reserves aged pinned (input, path) pairs with the
       allocator's reservation logic (``csw_alloc_reserve``), so such a head
       with room is granted within 432 cycles of turning aged
       (``fabric.rst``, Reservations in stage one)
     - unit ``fab16_busy``, which runs the case at six start offsets and
       checks the bound. On the RTL before the fix it failed at four of
       them, and it passes with the fix. Top-level ``fab_aged_wait`` (CI: 16 ports
       multistage) checks the bound from the ports and failed in three of
       its six rounds on the RTL before the fix
   * - F-10
     - An aged unordered head in the first stage has room on seven paths
       that other inputs keep busy with five-flit messages, and none on the
       path its own input streams five-flit messages on (its request queue
       for a held egress port is at its cap behind that path). Its input is
       free only while the seven paths are busy, so it is never offered:
       only aged pinned heads made reservations, and an unpinned head had no
       stated bound.
     - medium
     - an aged head of any class reserves as a pinned one does, an
       unpinned one on any unfenced path below its caps that has room or is
       busy, and an aged unpinned head may take every unfenced path
       whatever its credit, so a pair
       with an aged head and room is granted within 432 cycles of turning
       aged (``fabric.rst``, Reservations in stage one)
     - unit ``fab16_unpinned``, which runs the case at six start offsets
       and checks the bound. On a copy of the RTL before the fix it failed
       at four of them (offsets 2 to 5), and on a copy with only the
       reservation of unpinned heads taken back at the same four, and it
       passes with the fix. Every top-level test checks the bound of every
       pair (``csw_fab_first_wait_props``)

Review of the registered unit borders
-------------------------------------

A fresh review of the registers on the borders between the port units and
the central units was run from the requirements and the changed sections of
the interface specification and of the notes on the allocator, the ingress,
the egress and the multistage fabric: the registered grant of the flat allocator with its mask and
read-ahead, the per-port copies of the route table, the registered slice
operations of the ingress, the per-class credit-stall timers of the egress,
and the first fabric stage's bound for aged unpinned heads. It read no RTL.
Each case with a test was run with ``make top-test`` on a merge of the
designers' branch.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B-1
     - ``CRD_TIMEOUT`` is 4. The partner of port 7 is a home that takes no
       request but keeps taking snoops, responses and data and returning
       their credit, as in the blocked-home rule of the interface
       specification (Performance). Requests for port 7 wait in its egress, and no credit
       naming the request class comes back, so the request timer fires
       about 70 cycles later and port 7 stalls. From then on every snoop,
       response and data message for port 7 is discarded (snoops answered
       with ``RSP_ERR`` status 3), although the partner sinks them. That
       breaks the blocked-home rule, which keeps these classes moving to
       the blocked port, and the requirement that a blocked request never
       holds up a snoop or a response. With the reset value of
       ``CRD_TIMEOUT`` the same happens after 65,536 cycles.
     - high
     - fixed: only the class whose timer fired stalls. Its messages at the
       port are discarded with their events and error responses, the port
       publishes zero credit in that class alone, and the other classes
       keep sending with their credit (interface specification, Credit
       stall and Performance)
     - egress unit case ``egr8_live`` passes: with the request class
       stalled, every snoop, response and data message offered is sent
       and every request is discarded and answered. ``protected_pool_stall``
       (MIN8 in CI) passes with the test brought to the specification:
       34.9 flits per 40 cycles reach the home in MIN8 and 34.2 in the
       coherent build, against 33, and the home's requests are answered
       with error responses once its request timer fires (315 in MIN8 and
       612 in the coherent build, with seed 41)
   * - B-2
     - ``CRD_TIMEOUT`` is 4. The partner of port 5 returns each credit
       100 cycles after its flit, four ports keep a stream of
       single-flit responses queued for port 5, and a ``CMP_DATA`` of four
       payload flits waits there for five credits at once. Each protected
       credit that comes back is spent by a response before five have
       gathered, so no data flit leaves and no credit names the data class.
       The data timer fires and port 5 stalls, and the messages for a
       partner that returns credit every cycle are discarded. The egress
       notes list this as a known limit, but the interface specification
       does not say it.
     - medium
     - fixed: a returned protected or general credit restarts the timer
       of every class that may spend it, besides the class it names
       (interface specification, Credit stall). A class whose partner
       returns no credit that it can spend still stalls. The data message
       can still wait while the responses take each credit, which the
       egress notes list as a known limit
     - ``stall_slow_partner`` (seed 51) passes in MIN8 and the coherent
       build: ``CRD_STALLED`` stays zero and every data message is
       delivered once the responses stop (``make top-test
       TEST=stall_slow_partner SEED=51 BUILD=min8`` and
       ``BUILD=coherent``). ``order_class_stall``, ``order_credit_stall``,
       ``protected_pool_stall``, ``coh_snoop_stall`` and the egress unit
       cases ``egr8_class``, ``egr8_snoop``, ``egr8_due`` and ``egr8_live``
       still stall the class whose credit is held. Before the fix the test
       failed in both builds with 5 data messages discarded
   * - B-3
     - Port 0 sends 200 single-flit requests to port 3 back to back, with
       nothing else in the switch and every sink ready. They share one
       VOQ, which the allocator masks in the cycle after each grant, so
       the queue is granted every other cycle and port 3's tx carries 0.5
       flits per cycle. Port 0's buffer then fills, and its partner is held
       to half the link rate. The interface specification (Performance)
       says the messages of one rx port still follow each other at one flit per cycle, and before the
       registered grant they did. Snoop and response runs behave the same
       way, and a home's stream of completions to one agent is such a run.
     - medium
     - fixed: each VOQ offers its second message beside its head, both
       from registers, and the allocator takes the second in place of the
       head named by its registered grant (``doc/allocator.rst``, The
       grant)
     - ``voq_stream`` (MIN8 in CI): 0.99 messages per cycle in every class
       in the coherent build (seed 50), against 0.50 with the mask alone
   * - B-4
     - ``CRD_TIMEOUT`` is 4. The partner of port 7 returns every credit 60
       to 90 cycles after its flit, and single-flit requests, snoops and
       responses for port 7 arrive without a break beside data messages.
       Each returned shared credit is spent by a single-flit message before
       a data header has ``len + 1`` of them, and a request, which cannot
       spend protected credit, finds each general credit taken by the
       other classes once the protected pool is empty. The timers restart
       on every shared credit (B-2), so nothing stalls, but in
       ``stall_live_partner`` port 7 goes 326 cycles without a data flit
       or a credit naming data and 209 without a request, and nothing
       bounds either wait while the stream lasts.
     - high
     - fixed: the credit hold (interface specification, Egress
       arbitration, Credit hold). A header that stays short of credit for
       eight returned credits that its class may spend arms its class, and
       one armed class at a time is held. The other classes then start
       only single-flit messages on dedicated credit, or keep one shared
       credit back while requests are held, so the returned credit gathers
       for the held class. The hold ends when a header of the class starts,
       when its timer fires or the link goes down. The specification gives
       the bound for a partner that returns usable credit every T cycles
     - egress unit case ``egr8_hold`` passes: with eight protected credits
       returned 40 cycles after their flits and a stream of snoops and
       responses, the data message leaves within the bound, against 2,455
       cycles (after the stream ends) on the RTL before the fix.
       ``stall_live_partner`` (seed 87) passes in MIN8 and the coherent
       build, as it did before the fix, and the longest time without a
       data flit or a credit naming data on the slow port falls from 326
       to 72 cycles in MIN8 and from 298 to 57 in the coherent build.
       ``protected_pool_stall`` (seed 41) gives 34.0 flits per 40 cycles in
       the coherent build and 34.9 in MIN8, and ``perf_throughput`` keeps
       83.8% (coherent) and 89.5% (MIN8)

These cases were worked through and run without finding a fault. A head
that the ingress has read ahead times out, and the message behind it is
granted on an idle egress at 33 offsets from the response, across its own
timeout tick (``timeout_read_ahead``, MIN8 and coherent, passes on the
registered grant, though the pins do not show which grants were fast). A
block reset after route writes leaves every entry unroutable at every rx
port until it is written again (``route_reset``, MIN8, passes on the
route-table copies, and in the coherent build before them). The zero-load
latency stays t+5 with the read-ahead and the fast grant, and t+6 without
them, inside the requirements' 6 cycles. The first stage's bound of 432
cycles for an aged unpinned head was recomputed as eight reservation steps
of ``6 * (8 + 1)`` cycles, which also covers a reservation that the input
already holds when the head turns aged (52 cycles and seven steps). The
grant mask meeting a reservation, an aged head, a multi-flit message and a
link going down was worked by hand, and no case grants a head twice.

A further fresh review of this section's borders read the requirements, the
interface specification and the sections of the unit notes that changed
with the registered first-stage grant, the offer registers and the egress
borders: "Multistage fabric" (Stage one and the path choice, Reservations
in stage one, Borders, Latency), "Ingress unit" (Normal operation, Buffer,
Routing, Ordering tracker), "Egress" (Tx path and latency, Generated
messages, Credit stall, Timing) and "Switch allocator and flat crossbar"
(The grant, The border). It read no RTL and ran no unit test or proof. The
cases below were worked by hand. Two top-level tests were written from the
interface specification, ``review_domain_paths`` and
``review_stall_bypass``, and run with ``make top-test`` together with
``route_write_burst`` (ms16, seed 53), ``fab_reset_midflow`` (ms16, seed
92), ``egr_credit_edge`` (ms16, seed 85) and ``coh_rsp_backpressure``
(MIN8, seed 86), which all passed. ``review_stall_bypass`` also passed in
the Verilator build of MIN8.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B-5
     - Ordered requests A1 and A2 of one domain, which has nothing in
       flight, are the head and second of one queue of port 2. Stage one
       grants A1 onto path 3 in cycle g. The grant reaches the ingress in
       g+1 and the tracker counts it only then, so the offer of g+1 still
       shows the domain unpinned, and in g+1 stage one offers A2 in place
       of A1. Taken as unpinned, A2 could be granted onto another path
       while A1 is in flight, and the two could leave out of order.
     - high, if open
     - none needed: the offer carries ``next_same``, and stage one pins a
       second of the head's own domain to the path of the head's grant
       register ("Multistage fabric", Stage one and the path choice)
     - ``review_domain_paths`` (ms16 and pooling, seed 95). From the
       element inputs it checks that each ordered message that entered a
       middle element before the message ahead of it in its domain had
       left on tx took that message's path. With three request and three
       data domains mixed with unordered messages in one queue, a slow
       sink, ``AGE_LIMIT`` 1 and fences in turn, 1,187 messages in ms16
       (54 granted in the cycle after the one ahead) and 1,272 in the
       pooling build (48) kept their path, and 240 and 155 took a new one
       after their domain drained
   * - B-6
     - The queue holds A1, B1 and A2, of domains A and B with nothing in
       flight. A1 is granted onto path 3 in g, and B1 in its place in g+1.
       In g+2 A2 is the second behind B1, so ``next_same`` is clear, and
       its pin comes from the offer register written in g+1, the cycle in
       which A1's grant reaches the tracker. A register written from the
       tracker's state of g+1 would still show domain A unpinned in g+2,
       and A2 could take another path while A1 is in flight.
     - high, if open
     - none needed: ``pinned``, ``path``, ``next_pinned`` and
       ``next_path`` are written from the tracker's next state at the
       entries of the head and second that the queue will have ("Ingress
       unit", Normal operation)
     - ``review_domain_paths``: 35 such triples granted in three
       consecutive cycles in ms16 and 23 in the pooling
       build, each domain on one path
   * - B-7
     - A fast grant of port 4's head reaches the ingress in g+1, but the
       head was not read ahead, so its header is sent in g+2. In g+2 the
       grant register may already hold the input's next grant, decided in
       g+1. Steered by that grant's path, the header would cross onto a
       path whose credit was charged for another message.
     - high, if open
     - none needed: a grant decided in g+1 follows the input's grant of g,
       so it is not fast, and the stage-one crossbar steers by the grant
       that arrived in g+1 ("Multistage fabric", Stage one and the path
       choice). The same holds when the input's earlier grant was not
       fast
     - not shown at the pins. Every multistage top-level test runs the
       crossbar's one-input-per-output assertion and the elements' credit
       assertions, ``review_domain_paths`` and ``latency_lengths`` among
       them
   * - B-8
     - The response class of port 5 is stalled, and a stall response in
       that class for port 5 is flushed at the head of its queue. If the
       registered waiting flag still shows it in the next cycle, a slot
       that reaches port 5 then is used, and nothing of the stalled class
       can win (the egress notes name a cancelled snoop head as another
       such slot). A single response for port 5 arrives from
       the fabric in the same cycle, with its VC queue empty. The egress
       notes allow a bypass when the arbiter has no winner and the slot
       allows the flit's class, and in a used slot the slot allows the
       stalled classes. The room flags of a stalled class read all ones,
       and a discard is marked void only in the read stage, which a bypass
       skips. Read so, the response is shown on tx, perhaps without
       credit, where the interface specification (Credit stall) says that
       a stalled class presents nothing on tx.
     - medium, not shown
     - fixed: a stalled class never bypasses, in any cycle, so its flit is
       queued and discarded from the queue in a later slot. "Egress" (Tx
       path and latency) says so, and the assertion ``StalledNoBypass``
       checks it in every top-level test
     - ``review_stall_bypass`` (ms16 seeds 96 and 97, MIN8 seed 96) passes:
       port 5 stalls in the response class and port 6 in the request
       class, the partner of port 5 keeps ``CLEAN_EVICT`` messages for
       port 6 queued, so every discard at port 6 makes a ``CMP_ERR`` that
       port 5 drops, and single responses reach port 5 at 3% of cycles.
       Over 30,000 cycles of the stall (871 responses and ``ERR_COUNT[9]``
       at 2,748 in ms16 with seed 96, 771 and 2,649 with seed 97, 633 and
       2,509 in MIN8) no response flit left on its tx. The pins do not
       show whether a response arrived in such a slot
   * - B-9
     - "Multistage fabric" (Stage one and the path choice, its synthesis
       paragraph) says that ``req_i`` comes from ingress registers except
       ``aged``, which the ingress forms with a compare in the same cycle.
       The Borders table there, "Switch allocator and flat crossbar"
       (Eligibility) and "Ingress unit" (Normal operation) say that every
       field of the offer leaves a register. The timing runs quoted in the
       stage-one section depend on which holds.
     - low
     - fixed in the text: the stage-one paragraph now says that every
       field of ``req_i`` leaves an ingress register, and that its table
       predates that
     - none (text)
   * - B-10
     - The Borders row of ``out_meta_o`` and ``out_data_o`` into the egress
       ("Multistage fabric") says that the egress takes an arriving flit
       through its tx pick in the same cycle and that the border does not
       hold. "Egress" (Tx path and latency, Timing) now keeps the fabric
       flit out of the arbitration, so it meets only the select of one
       registered bypass flag and the muxes of the tx register.
     - low
     - fixed in the text: the row says that the border holds, with the
       select of one registered bypass flag on the egress side
     - none (text)
   * - B-11
     - A ``ROUTE`` write has its access phase in cycle a. A header received
       in a+1 is routed in a+2 from the entry read ahead in a+1, into
       which the broadcast of a+1 is forwarded, so it takes the new entry.
       A wait-queue head released in a+1 reads its ingress's copy in a+1
       and takes the old one, and a head released in a+2 the new one.
       The interface specification (Routing and ordering) draws the line
       at the routing cycle, old up to a+1 and new from a+2, and every
       copy changes at the end of a+1, so no ingress routes by an entry
       that another has replaced.
     - none
     - none needed ("Ingress unit", Routing)
     - ``route_write_burst`` (coherent, MIN8 and pooling in the list),
       also run in ms16 (seed 53): 6 to 8 of its 8 sending ingresses
       sent headers in each of the last two cycles of the old entry and
       the first of the new, and it passed
   * - B-12
     - A block reset in the cycle after stage one decided a grant, with
       offer registers of second messages set, the header path of each
       input held for a message in flight, and a stalled flag in the
       top's register before the slot turn. After the reset every queue
       is empty, so a grant or offer register that kept its value would
       pop an empty queue or offer a message that is gone.
     - high, if open
     - none needed: these registers are control state, which the
       requirements have reset, and the interface specification (Reset
       and link start) says that a reset loses every message and clears
       every register
     - ``fab_reset_midflow`` (ms16, pooling, coherent and MIN8 in the
       list), also run here in ms16 (seed 92), and it passed
   * - B-13
     - Port 3's two-entry queue of slice responses holds one response,
       and a slice pushes another in cycle t with no pop. A ready register
       loaded from the count of t would still read high in t+1, and a push
       then would meet a full queue and be lost. With the queue full and a
       pop in t, the same register would read low in t+1, and a stream
       from one slice would lose a cycle per response.
     - none
     - none needed: the register is loaded with the ready that the next
       count gives, the pop selecting between two compares, and asserted
       equal to the decode of the count ("Egress", Generated messages)
     - ``coh_rsp_backpressure`` (coherent and MIN8 in the list), also
       run here in MIN8 (seed 86), and it passed
   * - B-14
     - Port 15 holds one general credit and no other credit a request may
       spend. A single-flit request from the fabric is bypassed in cycle
       t and spends it when it is loaded into the tx register, and in t+1
       a buffered request of the other VC would win. If the flags of t+1
       did not take the bypass's spend, that request would start on a
       credit already spent.
     - none
     - none needed: a bypass goes only in a cycle with no winner and an
       empty read stage, so it spends alone, and it spends and reserves at
       the load as a read flit does ("Egress", Tx path and latency and
       Downstream credits)
     - ``egr_credit_edge`` (coherent, MIN8 and ms16 in the list), also run
       here in ms16 (seed 85): 218 flits spent a credit in the first cycle
       it could be spent and 31 headers started on exactly the credit they
       needed, and the port model checks the credit of every tx flit

Review of the ``txn_id`` match of home snoops
---------------------------------------------

A fresh review of the change that makes a home snoop carry the ``txn_id`` of
the request it serves, and join a REQ entry only on that read's ``txn_id``,
was run from the requirements, the interface specification and the changed
sections of the coherence specification (Home agents, Slice operations,
Coherence tracker, Timeouts, Models). The cases below were worked by hand
and in copies of the message model, and one was run in the slice core
testbench. The silent cut passes as committed (431,102 states). A copy with
the switch's ``DATA_ERR`` no longer ahead of the home's late completion
fails with the same trace whether the ``txn_id`` match is on or off, and a
copy that holds every completion to an agent while the switch's
``DATA_ERR`` to that agent waits passes the silent cut with the same state
count. ``make model`` passed whole with ``cex_silent_order`` (S-1) added. A
copy of the silent cut with agent 1 also on line 0, so that both agents
share it, explored 16.0 million states in 326 s with no safety error. Its
liveness check had not finished when the run was cut at 600 s, so that
copy is no pass, and the shared line stays outside the committed cut.

These cases were worked through without a fault. The late snoop meets the
requester's next Lookup parked, or in the pipeline on the same set, and
opens a SNP entry that does not hold that Lookup, because the requester is
never among its targets. In broadcast mode the late snoop goes to every
other configured agent and no REQ entry of another agent can be open on the
line. A late snoop that wins the race against the timer joins its own read,
and the timer then finds a REQ entry whose own snoop has arrived. A
released read that also reaches its head timeout gives the requester a
second ``DATA_ERR`` with the same ``txn_id``, which it drops. The next read
may overtake the timed-out read on the way to the home, because requests of
one class between two ports may be reordered across VCs. The home then
serves the next read first, its own snoop joins and completes, the late
snoop finds no REQ entry or parks behind the open read's own snoop until
its Complete, and the late completion is dropped by its ``txn_id``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 7 30 18

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S-1
     - A0 reads line 0 and its home takes the read and stays silent. The
       REQ entry expires, and the switch's ``DATA_ERR`` waits at A0's
       egress for data credit. A1's Lookup of line 1 misses into the full
       set, and the ``BI_SNP`` to A0 (answered ``BI_RSP`` from IS_D) frees
       the way with A0's bit. The home's late snoop is processed and its
       late ``CMP_DATA`` reaches the same egress. The data class picks
       round robin among its VCs and the generated-message queue, so the
       ``CMP_DATA`` can leave first. A0, still in IS_D with that
       ``txn_id``, installs the line and drops the ``DATA_ERR``, and holds
       line 0 with no sharer bit. A later ``RD_OWN`` of A1 is filtered
       away from A0, which keeps a stale copy. The change neither helps nor
       hurts. In that window A0 still has the read in flight, so it has no
       newer read of the line and no REQ entry can match, and the late
       snoop opens a SNP entry under either rule.
     - high
     - fixed by an egress rule (coherence specification, Timeouts): while a
       slice's ``DATA_ERR`` waits at an egress, no data message from a port
       starts on tx there. It is enough because the ``DATA_ERR`` is queued
       there before the late completion can arrive. The slice queues it at
       expiry. The late snoop is processed after the expiry, or it would
       have joined. Its ``RSP_FLT`` leaves the slice after the
       ``DATA_ERR``, because a slice's responses leave in order, and the
       home completes only after the ``RSP_FLT``. The rule needs both
       messages on one port (S-2)
     - unit ``egr8_err_first`` (``make unit-test UNIT=egress``) and
       top-level ``coh_silent_order`` (seed 103, min8 and coherent), which
       failed on the RTL before the rule with the ``CMP_DATA`` first on tx.
       ``make model`` runs the silent cut with the rule and
       ``cex_silent_order`` without it, which fails with "every held line
       has its sharer bit" (trace: read, home takes it, expiry, A1's
       Lookup, ``BI_SNP``, ``BI_RSP``, broadcast mode ended, late snoop,
       ``RSP_FLT``, late ``CMP_DATA`` first on the link)
   * - S-2
     - ``AGENT[0]`` is node 5 on port 1, and ``ROUTE[5]`` has candidates 1
       and 2 valid (a die with two links), which no rule forbids. The
       switch's ``DATA_ERR`` leaves on port 1, the first valid candidate,
       and the late ``CMP_DATA`` on port 2 when port 2 has more data
       credit, so no egress rule orders the two. The same breaks the
       Complete at tx (DR-3): A0's ``CMP_DATA`` leaves port 2, its Complete
       closes the REQ entry, and the copy of an I/O write's ``SNP_INV``
       that parked on it leaves port 1. If link 2's adapter is slower, A0
       answers ``RSP_I`` from IS_D, the home writes the new data, and A0
       then installs the old (the R2-1 case).
     - high
     - fixed in the specification: the route-table entry of a configured
       agent's node ID has exactly one valid candidate, the agent's egress
       port (coherence specification, Registers)
     - none (a rule on software)
   * - S-3
     - Node 5 is configured agent A0 and also sends ``WR_POSTED``. Neither
       specification gives a node ID rule for I/O agents or says when the
       ``txn_id`` of a posted write, which has no completion, may be used
       again. A0 sends ``WR_POSTED`` of X with ``txn_id`` 40 and then
       ``RD_SHARED`` of X with ``txn_id`` 40. The read's REQ entry (X, A0)
       opens, and the home takes the write first. Its ``SNP_INV`` names
       node 5 with ``txn_id`` 40, so it joins the read's entry and sets the
       own-snoop flag. The read's own ``SNP_SHARED`` then parks until the
       entry's Complete (tracker rule 3). The Complete needs the home's
       ``CMP_DATA``, which needs that snoop's ``RSP_FLT``. The entry waits
       only for its Complete, so its timer logs it and keeps it, and a
       parked snoop has no timer, so line X hangs at the home. With
       ``txn_id`` 41 the write's snoop no longer joins, where the rule before
       the change joined it and hung the same way, so the change narrows
       the case to an equal ``txn_id``. An ``RD_CUR`` of node 5 with the
       read's ``txn_id`` is worse, because its ``CMP_DATA`` makes a
       Complete that closes the read's entry before the read's data.
     - high
     - fixed in the specification: an I/O agent never has the node ID of
       a configured agent, and a configured agent sends no ``RD_CUR`` or
       ``WR_POSTED`` (coherence specification, Registers)
     - unit ``posted_txn`` (sf8 and sf16) still fails on this input, which
       the rule now puts outside the protocol, and stays listed in
       ``dv/unit/known_failures.txt``
   * - S-4
     - A0 sends ``RD_SHARED`` of X with ``txn_id`` 7 while A1 holds X in S.
       The home stays silent, and A0 gets the switch's ``DATA_ERR``. A0's
       die is then reset alone (its link goes down and up), numbers its
       transactions from the start again, and sends ``RD_OWN`` of X with
       ``txn_id`` 7. The home's late ``SNP_SHARED`` with ``txn_id`` 7 joins
       that read's REQ entry and leaves A1 in S. The home's late
       ``CMP_DATA`` (``granted`` S) reaches A0 in IM_D, which takes it for
       its ``RD_OWN`` and goes to E, then M on a store, while A1 still reads
       the old value until the home serves the ``RD_OWN``. Timeouts asks an
       agent not to reuse such a ``txn_id`` for 134 million cycles, but
       does not say whether that holds across the agent's own reset. The
       rule before the change joined on any ``txn_id`` and failed here too.
     - medium
     - fixed in the specification: the rule holds across a reset of the
       agent (coherence specification, Timeouts)
     - none (a rule on agents)
   * - S-5
     - ``TRK_TIMEOUT`` is at its reset value (65,536 cycles), a home stops
       answering, and an agent keeps 64 reads to it in flight. Each ends in
       ``DATA_ERR``, so the agent retires 64 ``txn_id`` values every 65,536
       cycles. It has used up all 4,096 values in about 4.2 million cycles
       (10 ms at 400 MHz), and from then on it may send no read to any home
       until 134 million cycles after the first of them. Only a
       ``DATA_ERR`` from ID 62 with ``status`` 3 can be followed by late
       messages of its read, because a home's own ``DATA_ERR`` ends its
       transaction and an unroutable read never reaches a home. The snoop
       join and the Complete also match per line.
     - low
     - fixed in the specification: the rule covers reads ended by the
       switch's ``DATA_ERR`` with ``status`` 3, and later reads of the same
       line (coherence specification, Timeouts)
     - none (text)
