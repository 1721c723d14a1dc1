Coherence slice core
====================

Each of the four coherence slices owns a quarter of the line addresses. Its
core (``csw_slice_core``) holds one bank of the snoop filter, the coherence
tracker and the pending table, and runs every slice operation through one
five-stage pipeline. The slice wrapper puts the core beside the snoop
multicast engine, the port-to-slice operation network and the filter
registers. The rules the core implements are those of the coherence
specification. This document gives the core's ports and its inner design.

Address map
-----------

Line address bits 1:0 select the slice. The next ``SET_W`` bits select the
set within the slice's bank, and the rest of the line address is the tag.

.. list-table::
   :header-rows: 1

   * - Build
     - ``SF_ENTRIES``
     - Sets per bank
     - Set bits
     - Tag bits
     - ``NUM_AGENTS``
   * - 8-port corner
     - 16K
     - 256
     - 9:2
     - 39:10
     - 4
   * - coherent
     - 128K
     - 2048
     - 12:2
     - 39:13
     - 16
   * - 32-port corner
     - 512K
     - 8192
     - 14:2
     - 39:15
     - 32

Sets alternate between two one-port sub-banks by set bit 0 (line address
bit 2), so a stream of lines with consecutive addresses in one slice
alternates sub-banks.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 20 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``upd_op_i``, ``upd_ready_o``
     - in, out
     - ``coh_op_t``
     - Count, Complete, Evict done and BI response operations
   * - ``snp_op_i``, ``snp_ready_o``
     - in, out
     - ``coh_op_t``
     - Snoop operations
   * - ``lkp_op_i``, ``lkp_ready_o``
     - in, out
     - ``coh_op_t``
     - Lookup operations
   * - ``agent_cfg_i``
     - in
     - ``agent_cfg_t [32]``
     - agent table, node ID, egress port and valid per agent index
   * - ``sf_bcast_i``
     - in
     - logic
     - the filter is in broadcast mode
   * - ``sf_init_i``
     - in
     - logic
     - one-cycle pulse, sweep the bank to invalid
   * - ``sf_init_done_o``
     - out
     - logic
     - no sweep is running, operations are accepted
   * - ``sf_uncorr_o``
     - out
     - logic
     - one-cycle pulse, an uncorrectable array error was found
   * - ``sf_bi_timeout_o``
     - out
     - logic
     - one-cycle pulse, a BI entry timed out
   * - ``trk_timeout_i``
     - in
     - logic [15:0]
     - ``TRK_TIMEOUT`` in ticks
   * - ``err_evt_o``
     - out
     - ``err_evt_t``
     - error event, one per cycle at most
   * - ``rel_o``, ``rel_ready_i``
     - out, in
     - ``slice_rel_t``
     - verdict on a held message: release a Lookup's read or an Evict done's
       ``CMP``, forward or drop a counted answer
   * - ``mc_load_o``
     - out
     - ``mc_load_t``
     - snoop of a tracker entry and its targets, for the multicast engine
   * - ``mc_cancel_o``
     - out
     - ``mc_cancel_t``
     - cancel the copies of an entry that have not left
   * - ``gen_o``, ``gen_ready_i``
     - out, in
     - ``gen_msg_t``
     - generated response, routed by its ``dst_id``

The parameters are ``SLICE`` (the slice index, 0 to 3), ``FLIT_W``,
``SF_ENTRIES`` and ``NUM_AGENTS``.

Operation queues
~~~~~~~~~~~~~~~~

The three operation inputs are valid/ready interfaces, with valid in
``coh_op_t.valid``. An operation moves in a cycle in which both are high. A
sender must hold an offered operation unchanged until it moves, and must not
derive valid from ready. The ready of a queue depends on the offered
operation's set and on the valid of the queues ahead of it, because the core
starts at most one operation per cycle. The order is: updates, retried
snoops, new snoops, retried Lookups, new Lookups, with the core's own timeout
work ahead of all of them.

A queue is not ready while ``sf_init_done_o`` is low. Besides that:

* The update queue is ready unless the operation's set is in the pipeline
  or has a row waiting in a write buffer, or it is a Count or an Evict done
  and the release queue has no room.
* The snoop queue is ready only if the pending table has an entry free for a
  snoop and the response queue has room, besides the set check.
* The Lookup queue is ready only if the pending table has one of the
  Lookups' 56 entries free, counting Lookups in the pipeline that may park,
  and the release queue has room.

The fields each kind uses are below. The agent of an operation is the lowest
valid agent table entry whose node ID equals the named node. A Lookup whose
requester is not in the table is released at once and changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 16 14 70

   * - Kind
     - Queue
     - Fields used
   * - Lookup
     - Lookup
     - ``port``, ``slot``, ``gen``; ``hdr.addr``, ``hdr.src_id`` (requester),
       ``hdr.txn_id``
   * - Snoop
     - snoop
     - ``hdr.opcode``, ``hdr.addr``, ``hdr.src_id`` (home), ``hdr.txn_id``,
       ``hdr.orig_id`` (requester)
   * - Count
     - update
     - ``port``, ``slot``, ``gen``; ``hdr.opcode``, ``hdr.addr``,
       ``hdr.src_id`` (responder), ``hdr.agent_mask`` (tag)
   * - Complete
     - update
     - ``hdr.addr``, ``hdr.dst_id`` (requester), ``hdr.txn_id`` (the read's)
   * - Evict done
     - update
     - ``port``, ``slot``, ``gen``; ``hdr.addr``, ``hdr.dst_id`` (the evicting
       agent)
   * - BI response
     - update
     - ``hdr.addr``, ``hdr.src_id`` (responder), ``hdr.agent_mask`` (tag)

Every copy the slice sends carries the tag of its tracker entry in
``agent_mask``, with the entry index in bits 7:0 and the entry's 24-bit
generation in bits 31:8, and the answers echo it. A Count or BI response
counts only if its tag names a valid entry of that generation, on the
operation's line, that still waits for the responder (not a BI entry for a
Count, a BI entry for a BI response). Otherwise it is late and changes
nothing. A Complete counts only for the REQ entry of its line whose requester
and ``txn_id`` it names, and a Snoop joins only the REQ entry of its line
whose requester and read ``txn_id`` equal its ``orig_id`` and ``txn_id``.

Releases and generated responses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rel_o`` and ``gen_o`` are the heads of two small queues (8 entries each),
valid/ready with valid in the structure. The core reserves room in them before
it starts an operation that may push, so the pipeline never waits for them. A
Lookup that is released at once, with its read not held and the release
queue empty, leaves ``rel_o`` four cycles after it was accepted (accepted in
cycle t, ``rel_o`` valid in cycle t+4). Each cycle that its read is held for
the write buffer (at most four, see Pipeline) adds one, so it leaves at t+8
at the latest when the queue is empty.

Every Lookup that is released, every Evict done and every Count gets one
entry on ``rel_o``, naming the port, slot and slot generation of the held
message. ``drop`` is set only for a late Count, whose answer the ingress then
discards. A parked Lookup gets its release when it is retried and succeeds.

The generated responses are single-header messages from ID 62. Fields that
are not listed are zero.

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Opcode
     - Class
     - Fields
   * - ``RSP_FLT``
     - response
     - ``dst_id`` the home (the snoop's ``src_id``), the snoop's ``txn_id``,
       ``addr`` and ``orig_id``, ``agent_mask`` the agents it answers for
   * - ``RSP_ERR``
     - response
     - as ``RSP_FLT``, with ``status`` 3
   * - ``DATA_ERR``
     - data
     - ``dst_id`` the requester, the Lookup's ``txn_id`` and ``addr``,
       ``status`` 3, ``len`` the payload flits of one line

Multicast engine
~~~~~~~~~~~~~~~~

``mc_load_o`` is registered. It is valid for one cycle, in the cycle after
the decide stage handled the snoop, and the engine must take it in that
cycle. It names a tracker entry (0 to 191), the agents to copy to (bits of
agent indexes, never the requester) and the header of the copies. A copy is
that header with ``dst_id`` set to the agent's node ID and ``mcast`` set. The
header holds the snoop's ``opcode``, ``src_id`` (the home), ``txn_id``,
``addr`` and ``orig_id``, the entry's tag in ``agent_mask``, and zero
elsewhere. An entry is loaded at most once while it is allocated.

A ``BI_SNP`` has ``src_id`` and ``orig_id`` 62, ``txn_id`` equal to the
entry index and ``addr`` the victim line.

``mc_cancel_o`` is registered like ``mc_load_o`` and asks the engine, for
one cycle, to drop every copy of the entry that has not left on tx. The core
expects no answer, because it gives up every missing answer of the entry in
the same decide. The entry closes then, or at its Complete, and a later load
of the same index comes one cycle after the cancel at the earliest. The
engine must apply the cancel before such a load.

Errors and filter control
~~~~~~~~~~~~~~~~~~~~~~~~~

``err_evt_o`` reports one error per cycle: ``ERR_SF_CORR`` or
``ERR_SF_UNCORR`` with the header of the operation whose row read found it
(one event per row, however many ways were bad), and ``ERR_TRK_TIMEOUT`` with
a header naming the entry's line, ``txn_id`` and ``orig_id``. ``port`` is the
operation's port, and 0 for a timeout.

Broadcast mode is kept by the filter registers for all four slices, since an
error in one bank must put the whole filter into broadcast mode. The core
reads it on ``sf_bcast_i`` and asks for it with ``sf_uncorr_o`` and
``sf_bi_timeout_o``. ``sf_init_i`` starts a sweep: from the next cycle the
core takes no operation, not even a retry or a timeout, and waits until its
pipeline is empty and both write buffers have been written, which takes at
most 16 cycles. It then writes every row invalid, one row per cycle in each
sub-bank, and raises ``sf_init_done_o`` in the cycle after the last row. A
reset starts the same sweep. While the reset is asserted the sweep writes
row 0 of both sub-banks, and it walks the rows once the reset is released.
The tracker and the pending table are not cleared by a sweep.

Pipeline
--------

Stage 1, arbitrate (``csw_slice_arb``), picks one operation from the
candidates in the order above. A candidate whose set is held by an operation
in stages 2 to 5 is skipped, and there is no bypass. Stage 2, read, reads the
row of the set from its sub-bank and compares the line with every tracker
entry. A Complete changes only its tracker entry, so it makes the compare
but leaves the sub-bank free (and finds no array error). Stage 3, check,
corrects and checks each way in the bank's decoders, compares tags and finds
the hit way and the victim (``csw_sf_check``), and reduces the tracker
compare to the one entry the operation works on, which it reads. Stage 4, decide (``csw_slice_decide``), applies the operation: it
builds the new row, changes the tracker and the pending table, and pushes
releases, multicast loads and generated responses. Stage 5, write, encodes the
row and writes it back if it changed or if a way was corrected.

A one-port sub-bank can read or write in a cycle, not both. The read of
stage 2 has the port first. A stage 5 write that meets a read of its
sub-bank, or finds an older row still waiting, goes into the sub-bank's
write buffer, a queue of four rows. The oldest buffered row is written in the
next cycle in which the sub-bank is not read. The set of a buffered row
counts as busy in arbitrate like the sets of stages 2 to 5, so no operation
reads a row while its new value waits in a buffer, and the rows of one
buffer are always of different sets. The read in stage 2 holds for a cycle,
and stage 3 gets a bubble, only when its sub-bank's buffer is full and a
fifth write arrives, or when the oldest row has already waited 16 cycles.
The second case bounds how long a run of reads can keep a write out, and
with it how long a set stays busy.

Every operation takes one pass through the pipeline, and the core starts at
most one per cycle. A caching read takes three passes: its Lookup, the
home's snoop and its Complete. The first two read the row and the Lookup
writes it, so a whole read uses a sub-bank's port three times in three
passes, against the two ports of the two sub-banks. The Lookups, snoops and
Completes of different lines come in no fixed order, and runs of several
passes on one sub-bank are common. In the ``perf_filter_rate`` run on seed
78, a one-row buffer with a wait of four cycles held a read in about one
cycle in a hundred in every slice, and two rows in about one in two hundred.
With four rows and a wait of 16 cycles, two reads of one slice were held in
the whole run and none in the measured window (counts taken with a temporary
probe of the core, not part of the testbench).
A Complete does not use the port, so it drains a buffered row in both
sub-banks.

A Complete still takes its pass through arbitrate, read, check and decide,
and so a cycle in which a waiting Lookup could have started. It marks its
REQ entry completed and may close it, and a close frees the entry and wakes
the operations parked on it. The tracker has one update port and the
pending table one wake per cycle, and the close must be ordered with the
other operations of the line by the same-set rule, so we keep the Complete
in the one pipeline rather than add a second port and a second ordering
path for it.

The room in the release, response and timeout-event queues and in the
pending table is kept as counts in stage 1. A count rises when an operation
that may need an entry is accepted, and falls when the entry is popped or
when the decide stage finds that the operation needs none (a Lookup that
parks, a snoop with no ``RSP_FLT``). Arbitration compares registered counts
only.

Only operations of the same set touch tracker entries of lines in that set,
and those never overlap in the pipeline. The stage 2 compare is therefore
still exact when the operation decides. Free tracker and pending entries are
taken in stage 4 from the current state, because operations of other sets one
cycle apart compete for them.

Row format
~~~~~~~~~~

A row holds the 16 ways of a set, way 0 in the low bits. Each way is a SECDED
code word over its data (valid, tag, sharer vector and LRU rank, valid in the
top bit). The code is a Hamming code with the parity bits at the power-of-two
positions of the word, plus an overall parity bit on top.

.. list-table::
   :header-rows: 1

   * - Build
     - Way data bits
     - Way code bits
     - Row bits
   * - 8-port corner
     - 39
     - 46
     - 736
   * - coherent
     - 48
     - 55
     - 880
   * - 32-port corner
     - 62
     - 70
     - 1120

A single-bit error is corrected, counted and written back corrected. A way
with a double-bit error is logged as uncorrectable and written back invalid,
the filter enters broadcast mode, and a Snoop that read the row goes to every
configured agent but the requester. The sweep writes every way invalid with
rank equal to its way number, so the ranks of a set are always a permutation
of 0 to 15.

Replacement
~~~~~~~~~~~

Rank 0 is the most recently used way. A Lookup that hits or allocates a way
moves it to rank 0 and ages the ways that were more recent. A miss takes an
invalid way if the set has one, and otherwise the valid way of highest rank
that no tracker entry locks. A tracker entry locks the way of its line for as
long as it is allocated, except a BI entry after its timeout.

Error injection
~~~~~~~~~~~~~~~

The bank has no error-injection logic, so the simulated bank is the bank
that is synthesized. The testbench flips stored bits in the simulation
models of the RAM macros instead (``rtl/prim/models``). It calls
``csw_ram_model_pkg::flip`` with the instance path of a sub-bank's RAM
wrapper (``u_bank.g_sub[s].u_ram`` in the core), the row index (the set
number shifted right by one) and a mask over the whole row. The package
splits the mask over the macro tiles of the wrapper, and each model XORs
its part into its stored word at its next clock edge. A later write of the
word replaces the flipped bits, as it would in a real cell. The function
returns the number of macros that took a part, and the testbenches fail
when it is zero (a wrapper built from flops has no models to flip).

A flip is seen by the next read of its set only if no write of the row comes
between. A write at the same edge as the flip wins. A row whose new value
waits in a write buffer is always written before its set is read again,
because the set counts as busy until then, so a flip made while the row
waits (or while an operation of the set is in stages 2 to 5, whose write
may still come) is lost without an error. A sweep overwrites every flip. A
test that expects an error therefore flips a row while no operation of its
set is in the core and none is buffered, for example with the core idle, and
then sends the operation that reads it.

Tracker
-------

The tracker has 192 entries, of which REQ entries may take at most 128. The
fields that the searches read (kind, line, way, requester agent, waiting mask
and flags) are in flops, so the stage 2 compare covers all entries at once.
The fields that only the decide stage reads (requester node and ``txn_id``,
the stored snoop and the keep mask) are in a 192-entry RAM, read in stage 3
at the index of the one entry the operation works on and written in stage 4.
The decide stage compares the read's ``txn_id`` from this RAM with that of a
Complete or a Snoop.
A decide allocates an entry or changes one, never both, so one write port is
enough. Each entry keeps:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - kind
     - REQ, SNP or BI
   * - line, way
     - the line and, while it locks one, its way
   * - requester
     - agent index, node ID and ``txn_id`` of a REQ entry's Lookup
   * - snoop
     - ``opcode``, ``src_id``, ``txn_id`` and ``orig_id`` of its snoop
   * - waiting, keep
     - agent masks
   * - completed, own snoop, expired
     - flags
   * - generation
     - 24 bits, advanced by every close
   * - start
     - cycle count when the entry opened

Pending table
~~~~~~~~~~~~~

The pending table has 64 entries, of which Lookups may hold at most 56. A
parked operation keeps its whole operation in a RAM and, in flops, the
tracker entry it waits for (or any close, when it parked for want of a free
tracker entry or an unlocked way). A close of an entry wakes the operations
waiting for it and those waiting for any close, and a Complete wakes those
waiting for its entry (the snoops held behind a read's own snoop). A Lookup
that opened a BI entry waits for that entry, so it retries only once the
victim's way is free.
One woken operation per cycle is read from the RAM into a retry register,
snoops first, and competes in arbitration from there. A retried operation
keeps its pending entry until it is released, and parks again in the same
entry if it is still blocked.

Timeouts
~~~~~~~~

When an entry opens, the tracker stores its deadline, the cycle count plus
``trk_timeout_i`` ticks of 16 cycles, and whether its timer runs at all
(``trk_timeout_i`` not 0). Every entry compares its deadline with the cycle
count, so it is marked in the exact cycle it falls due, and a later write of
``TRK_TIMEOUT`` does not change the timers of open entries. Entries that fall
due are put into a 192-deep expiry queue, one per cycle, and each index is in
the queue at most once. The queue hands its head to a register that offers a
timeout operation to arbitrate ahead of all others, so the operation is
ordered with the operations of its set like any other. While it waits only
for its set to leave the pipeline, every other candidate is held back, so
nothing started behind it delays the timeouts that follow. Its decide logs
the timeout, cancels the entry's copies and gives up the missing answers as
the coherence specification says. Timeout events wait behind array errors in
an eight-entry queue whose room is reserved at arbitrate. Eight entries cover
the three operations between arbitrate and decide and the event in the
queue, so the queue never throttles a run of timeouts.

An entry can only open in decide, one per cycle, so with ``TRK_TIMEOUT``
unchanged at most one entry falls due per cycle, and the queue keeps up.
An entry closes 5 cycles after it falls due when nothing else is queued, and
its answer leaves the core a cycle later. The ``timeout_bound`` unit test
(``make unit-test UNIT=sf``) sees every one of 192 answers leave exactly
``TRK_TIMEOUT`` ticks plus 9 cycles after its operation was taken, which is
3 cycles before the entry opened. It opens them once back to back, and once so that two halves
with different timeouts fall due in turn, far from the order of their
indexes. The bound of ``TRK_TIMEOUT + 2`` ticks leaves 32 cycles.

Entries opened before and after a write that lowers ``TRK_TIMEOUT`` can fall
due in the same cycle. The queue still frees them one per cycle, so for as
long as the old value lasts an entry can be freed late, at worst by about 12
ticks when all 192 entries fall due together. A stalled generated-response
queue also holds timeouts back, because their answers need room there.

Results
-------

The whole slice (core, multicast engine and response register) and the
multicast engine alone were synthesized at their default parameters, which
are the coherent size (128K entries, 16 agents, 16 ports), against the
2.5 ns clock of ``syn/csw.sdc`` at the slow corner. The slice keeps its
filter rows and tracker cold state in RAM macros. Slack is taken before any
repair, with wires estimated by fan-out alone, and no layout was run.

.. list-table::
   :header-rows: 1

   * - Block (command)
     - Cells
     - Registers
     - Worst setup slack
   * - slice (``make synth SYNTH_TOP=csw_slice``), before the four-row
       write buffers
     - 216,247
     - 38,960
     - +60 ps
   * - slice core (``make synth SYNTH_TOP=csw_slice_core SYNTH_THREADS=2``)
     - 199,532
     - 39,340
     - -13 ps
   * - multicast engine (``make synth SYNTH_TOP=csw_snp_mcast``)
     - 33,942
     - 4,927
     - +7 ps

Alone, the engine's worst path runs from a registered cancel through the
search for each agent's next entry. In the slice run, the engine's worst
endpoint (an agent's next-entry register) has 66 ps to spare. The worst path
of the slice runs
from the read data of a filter row through
SECDED decode and the victim choice into the decide registers. Each way has
its own copy of the register that selects the sub-bank of the read, because
one register driving the select of the whole row cost about a fifth of the
cycle in buffering. In the core run the copies were merged again, and the
path starts at one of them with a buffer tree of over 200 loads. The same
command on the tree before the four-row buffers gave 179,283 cells and
-27 ps on the same path, which the buffers do not touch. A run with the
copies given different reset values, so that they could not be merged, gave
-83 ps with the worst path starting at the macro row select of the RAM
wrapper instead, and that change was not kept. Most of the registers are the searched fields,
generations and deadlines of the tracker entries. The conflict-free Lookup
stream of the smoke test (``make unit-test UNIT=slice``) is taken at one
Lookup per cycle, 32 in 32 cycles. The write buffers of the bank (four rows
in each sub-bank) hold about 7,100 of the registers, and the mux in front of
each sub-bank's write data is off the worst path.

Throughput is below. The target is one lookup per bank per cycle on a
conflict-free stream (interface specification, Performance). The top-level
figures count the operations each core takes, over a window per bank that
leaves out the first and last cycles of the stream.

.. list-table::
   :header-rows: 1

   * - Figure (command)
     - Result
   * - passes per cycle, one core fed from its three queues, 120 reads
       (``make unit-test UNIT=sf``, ``flow_rate``)
     - 1.00
   * - Lookups per bank per cycle, coherent build, a burst of 120 Lookups a
       slice from two ports, sets alternating sub-banks, reads held at
       their homes (``make top-test TEST=perf_filter_rate SEED=78
       BUILD=coherent``)
     - 1.00 (412 in 412 bank cycles)
   * - passes per bank per cycle, same run, 900 whole caching reads a
       slice, 40-cycle home round trip
     - 1.00 (8,629 in 8,629 bank cycles, 0.33 Lookups)
   * - the same two figures in the 32-port corner (``BUILD=max32``)
     - 1.00 and 1.00

In every window of these runs each core took an operation in every cycle
in which one waited at its inputs. A Lookup alone reads and writes its row,
so a burst of Lookups at one per cycle uses every port cycle of both
sub-banks, and a row that enters a write buffer then leaves it only in a
cycle that some read gives up. The test's reads of each slice come from
two ports in set order, so consecutive Lookups of a slice alternate
sub-banks, as the conflict-free stream of ``interface.rst`` (Performance)
requires. A stream that gives one slice runs of Lookups on one sub-bank
is not conflict-free and loses cycles to the write buffers (the
one-sub-bank stream of ``perf_filter_rate_onesub`` runs at 0.50 Lookups per
bank per cycle). A Lookup arbiter that prefers the sub-bank not taken
last is not used, because with a round-robin pointer it can starve a
port whose Lookups stay on one sub-bank while a lower-numbered port on the
same sub-bank and a port on the other one keep offering. Four sub-banks a
bank would give such streams the port cycles they lack.
