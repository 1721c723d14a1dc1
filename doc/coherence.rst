Cochineal-SW coherence specification
====================================

The coherent build carries the traffic of three kinds of agents. Caching
agents (compute chiplets, up to ``NUM_AGENTS`` of them tracked) keep lines in
MESI states. Home agents (memory chiplets) own memory and keep no directory.
I/O agents read and write without caching. The switch keeps a snoop filter
of which caching agents may hold each line, and uses it to turn each home
snoop into a multicast to those agents only. The port, header and opcode
encodings are in the interface specification.

The rules here were checked with two Murphi models before the slice RTL was
written, and several of them were added because of what the models found
(see `Models`_).

Agents
------

Caching agents
~~~~~~~~~~~~~~

A caching agent keeps each line in one of the stable states I, S, E or M, and
in one of the transient states below while a transaction on the line is in
flight. It has at most one transaction per line in flight, and may have
transactions on several lines at once.

.. list-table::
   :header-rows: 1
   :widths: 15 30 55

   * - State
     - Entered by
     - Left by
   * - IS_D
     - ``RD_SHARED`` sent from I
     - ``CMP_DATA`` (to S or E, as ``granted`` says) or ``DATA_ERR`` (to I)
   * - IM_D
     - ``RD_OWN`` sent from I, or an invalidating snoop in SM_D
     - ``CMP_DATA`` (to E) or ``DATA_ERR`` (to I)
   * - SM_D
     - ``RD_OWN`` sent from S (the agent keeps its S copy meanwhile)
     - ``CMP_DATA`` (to E), ``DATA_ERR`` (back to S), invalidating snoop (to IM_D)
   * - SI_A
     - ``CLEAN_EVICT`` sent from S or E
     - ``CMP`` (to I)
   * - MI_A
     - ``WRITE_BACK`` sent from M
     - ``CMP`` (to I)

An agent in E may write the line and move to M without telling anyone. An
agent re-requests a line it has evicted only after the eviction's ``CMP`` has
arrived.

An agent applies the messages that arrive on its link in arrival order, across
all classes, and it answers every snoop whatever its own transactions are
doing. The answer depends only on the line's state when the snoop is applied:

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - State
     - ``SNP_SHARED``, ``SNP_CUR``
     - ``SNP_INV``
     - ``BI_SNP``
   * - I, IS_D, IM_D, SI_A
     - ``RSP_I``, no change
     - ``RSP_I``, no change
     - ``BI_RSP``, no change
   * - S
     - ``RSP_S``, stays S
     - ``RSP_I``, to I
     - ``BI_RSP``, to I
   * - E
     - ``RSP_S``, to S
     - ``RSP_I``, to I
     - ``BI_RSP``, to I
   * - M
     - ``RSP_S_DATA``, to S
     - ``RSP_I_DATA``, to I
     - ``WRITE_BACK``, to MI_A, then ``BI_RSP`` on its ``CMP``
   * - SM_D
     - ``RSP_S``, no change
     - ``RSP_I``, to IM_D
     - ``BI_RSP``, to IM_D
   * - MI_A
     - deferred
     - deferred
     - deferred

A snoop that finds the line in MI_A is recorded and answered when the
writeback's ``CMP`` arrives, with ``RSP_I`` (or ``BI_RSP``). The agent keeps
applying later arrivals meanwhile. We wait for the ``CMP`` because the
writeback travels in the data class and the response in the response class,
which the switch does not order. Answering at once would let the home finish
the snooping transaction from memory before the written data reaches it.

``SNP_CUR`` downgrades E to S, like ``SNP_SHARED``. An agent that kept E
could write after answering, and the non-caching reader would get data that
is already old when the home sends it.

A response to a copy of a multicast snoop has ``mcast`` set and keeps the
copy's ``txn_id``, ``orig_id`` and ``agent_mask``. A ``BI_RSP`` goes to ID 62
and echoes the ``txn_id`` and ``agent_mask`` of its ``BI_SNP``. The
``agent_mask`` of a copy holds the slice's tag (see `Timeouts`_).

Home agents
~~~~~~~~~~~

A home handles one transaction per line at a time, apart from evictions. For
each ``RD_SHARED``, ``RD_OWN``, ``RD_CUR`` and ``WR_POSTED`` it sends one snoop
to ID 63 naming the requester in ``orig_id`` and carrying the request's
``txn_id``, as its completion does:

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Request
     - Snoop
     - Completion
   * - ``RD_SHARED``
     - ``SNP_SHARED``
     - ``CMP_DATA``, ``granted`` S if any response was ``RSP_S`` or
       ``RSP_S_DATA``, E otherwise
   * - ``RD_OWN``
     - ``SNP_INV``
     - ``CMP_DATA``, ``granted`` E
   * - ``RD_CUR`` (I/O agent)
     - ``SNP_CUR``
     - ``CMP_DATA``
   * - ``WR_POSTED`` (I/O agent)
     - ``SNP_INV``
     - none; memory is written once every agent is covered

The home then waits until every configured caching agent is covered, by its
own response or by the agent mask of an ``RSP_FLT`` or ``RSP_ERR`` from the
switch. Data in ``RSP_I_DATA`` or ``RSP_S_DATA`` is written to memory as it
arrives, and the completion carries memory's value. If any agent was covered
by ``RSP_ERR``, a read completes with ``DATA_ERR`` and a posted write is
dropped (an agent that did not answer may still own the line). Both are
logged by the home. A snoop answer that arrives as ``DATA_ERR`` (a poisoned
``RSP_S_DATA`` or ``RSP_I_DATA``, with ``status`` 2 and ``mcast`` set) covers
its agent as ``RSP_ERR`` does: nothing is written to memory, a read completes
with ``DATA_ERR`` and a posted write is dropped.

A ``CLEAN_EVICT`` or ``WRITE_BACK`` is completed with ``CMP`` at once, even
while a transaction on the same line is in flight, and a ``WRITE_BACK``
updates memory first.

I/O agents
~~~~~~~~~~

An I/O agent reads with ``RD_CUR`` and writes whole lines with ``WR_POSTED``.
Neither visits a slice on the way to the home. Only the home's snoop for them
does, so the switch adds nothing to their latency.

Ordering
--------

The protocol relies on exactly these orderings and no others:

* An agent applies the arrivals on its link in order across classes. The
  switch sends a message on tx only after every message it sent earlier on
  that port, so a message sent after another's tail has left arrives after it.
* A slice reports a caching read's Complete when the completion's tail leaves
  on the requester's tx (not when the completion passes the switch). Any snoop
  copy the slice sends to that agent afterwards therefore arrives after the
  data.
* Ordered requests and posted writes keep their order within their ordering
  domain, as the interface specification says.

Inside the switch the four classes are independent queues, and messages of
one class between one pair of ports may be reordered across VCs. The slice
operations of different kinds may be processed in any order relative to the
messages that caused them. For example, the Lookup of an agent's next read
may be processed before the Count of that agent's ``RSP_I`` to an earlier
snoop on the line, when the answer waited in its ingress behind other
operations. The rules in `Coherence tracker`_ are written so that this is
harmless.

Message flows
-------------

A caching read, with agent A0 reading line X that A1 holds in S:

1. A0 sends ``RD_SHARED``. The ingress sends a Lookup to X's slice and holds
   the request.
2. The slice sets A0's sharer bit, opens a REQ entry for (X, A0) and releases
   the request, which is then linked into its output queue and goes to the
   home.
3. The home sends ``SNP_SHARED`` to ID 63 with ``orig_id`` A0 and the
   ``txn_id`` of A0's read. The slice joins it to A0's REQ entry, sends one
   copy to A1 and sends the home ``RSP_FLT`` covering every configured agent
   except A1.
4. A1 answers ``RSP_S``. The ingress sends a Count to the slice, holds the
   response until the slice has counted it, and then forwards it to the home.
5. The home sends ``CMP_DATA`` with ``granted`` S. When its tail leaves on
   A0's tx, the egress reports Complete, and the REQ entry closes once the
   Count has also been processed.

An eviction: A0 sends ``CLEAN_EVICT`` (or ``WRITE_BACK``). The home answers
``CMP``. The ingress turns the ``CMP`` into an Evict done operation and holds
it until the slice has cleared A0's bit, then lets it go to A0.

A non-caching read: the I/O agent sends ``RD_CUR`` straight to the home. The
home's ``SNP_CUR`` opens a SNP entry if any other agent's bit is set, and
copies go to those agents. With no bit set, the slice answers the home with
one ``RSP_FLT`` covering every agent and opens no entry.

Slice operations
----------------

The ingress (and for Complete the egress) turns messages into operations for
the slice of their line. Bits 1:0 of the line address select the slice, for
every kind of operation, so a ``BI_RSP`` must carry the address of its
``BI_SNP``. Their exact effects are below. "Entry on X" means a valid tracker
entry whose line is X.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Operation
     - Effect
   * - Lookup (A, X)
     - If it must park (see the tracker rules), it enters the pending table.
       On a hit, or a miss into a free way, A's bit is set (a new way starts
       with A's bit only), a REQ entry (X, A) is opened and the request is
       released. On a miss into a full set, the least recently used way not
       locked by an entry is the victim: with no sharer bit set it is simply
       replaced, otherwise a BI entry is opened for the victim and the Lookup
       parks until it closes.
   * - Snoop (X, requester R, txn_id)
     - The multicast set is every configured agent except R in broadcast mode,
       and otherwise the sharers of X except R. If a REQ entry (X, R) exists
       and its read has the snoop's ``txn_id``, the snoop joins it, and
       otherwise a SNP entry is opened (none if the multicast set is empty).
       The ``txn_id`` match is safe because a caching agent does not reuse
       the ``txn_id`` of a read of X that the switch timed out for a later
       read of X (see `Timeouts`_), so the late snoop of a read that timed
       out cannot match R's next read of X. The entry waits for one response per agent of the set and keeps a
       copy mask for them. A pending bit is set for each target, and one
       ``RSP_FLT`` goes to the home covering every configured agent outside
       the set, if there is any.
   * - Count (A, tag)
     - A late Count (see `Timeouts`_) is dropped with its response.
       Otherwise it clears A from the entry's waiting mask. An ``RSP_I`` or ``RSP_I_DATA``
       also clears A's bit, unless A is in the entry's keep mask or A has a
       REQ entry on the line. The entry may close.
   * - Complete (A, X, txn_id)
     - Marks REQ entry (X, A) of that ``txn_id`` completed. The entry may
       close. A Complete that finds no such entry is dropped.
   * - Evict done (A, X)
     - Clears A's bit of X and releases the held ``CMP``. It never waits.
   * - BI response (A, tag)
     - If the tag names a valid BI entry of that generation waiting for A,
       clears A from its waiting mask, and otherwise it is dropped. The entry
       may close.

An entry closes when it waits for no response and has no pending copy, and a
REQ entry must also be completed. A closing BI entry frees its way (valid bit
cleared). Every close wakes the parked operations that wait for it, which
retry as Lookups or Snoops.

The first group (Count, Complete, Evict done, BI response) never waits and
is taken first, then Snoop, then Lookup, new or retried. Snoops and Lookups
that wait do so in the pending table, never in the input queues.

Operations from the ports
~~~~~~~~~~~~~~~~~~~~~~~~~

Each slice has three input queues, one for the first group, one for Snoops
and one for Lookups. A round-robin arbiter per queue takes at most one
operation per cycle from the ports that offer one for it. Every port offers
its Lookups on a separate output per slice, beside one output for the other
kinds, so a port whose Lookup waits for a full Lookup queue can still pass a
Count, a Snoop or a Lookup to another slice. The order in which operations of
different ports or different queues reach a slice is free, and so is the
order of one port's Lookups to different slices. One port's Lookups to one
slice keep their order.

The egress reports the tail of every ``CMP_DATA`` and ``DATA_ERR`` that leaves
on tx, or is discarded by a link reset, and a Complete is made from it when
its ``dst_id`` is the node ID of a configured agent. The Complete names that
agent, the line and the completion's ``txn_id``, which is the read's. So a
Complete is also made for an error completion of a read, for the slice's own
``DATA_ERR`` and for a late completion from a silent home. The ``txn_id``
match keeps these from completing a later read of the same agent and line,
because an agent does not reuse the ``txn_id`` of a read that the switch
timed out for a later read of that line (see `Timeouts`_). The Completes of one port wait in a small queue and compete for
the first queue of their slice beside the ports' operations. While its own
Complete queue holds two, after the operation network has taken the earlier
ones, a port starts no new flit on tx, so a burst of
completions to one slice slows their ports down instead of losing a
Complete. The hold reaches the egress from a register, which is loaded each
cycle with the hold of the queue's next count, so it follows the count with no
added cycle and the egress meets it in its tx pick without a decode.

A release (or a drop verdict) for a held message reaches its port three
cycles after the slice makes it, when no other release waits for that port.
Releases from several slices to one port are kept per buffer slot and
generation and delivered one per cycle, in no particular order.

Coherence tracker
-----------------

Each slice has 192 entries (64 kept for SNP and BI) and a 64-entry pending
table (8 kept for parked snoops). An entry holds its type (REQ, SNP or BI),
line, requester, the stored snoop (opcode, ``txn_id``, ``orig_id``), a waiting
mask and a keep mask of ``NUM_AGENTS`` bits each, the completed flag, an
own-snoop flag, a 24-bit generation and its timer. The rules:

1. A Lookup on X parks while X has a REQ or BI entry, while any entry on X
   still waits for a response from the Lookup's own agent, while no tracker
   entry is free, or when it misses into a set whose ways are all locked.
   The second condition is new. Without it, an agent that answered ``RSP_I``
   and read the line again could be released before its ``RSP_I`` was
   counted, and the late Count would clear the bit of a line it holds.
2. A caching read is linked into its output queue only when it is released.
   Its Lookup is sent on arrival at the ingress. A later request of the same
   ordered domain waits, without a Lookup, until that release. Linking at
   arrival deadlocks even inside one slice: a port sends a read of L0 and then
   one of L1 in the same set, the L1 Lookup is processed first and takes the
   only free way, the L0 Lookup parks behind the locked way, and the released
   L1 read waits in the queue behind the held L0 read. With two slices the
   same happens across ports (port A reads X on slice 1 then Y on slice 2,
   port B reads Z on slice 2 then W on slice 1, and W and Y are released
   first).
3. When a snoop joins a REQ entry, the entry's own-snoop flag is set. From then
   until the entry's Complete, every other snoop on that line parks. Snoops
   that arrive before the own snoop are sent at once, because the home ordered
   them before the read. For example, A0's read of X has been snooped and its
   ``CMP_DATA`` waits for credit on A0's link. An I/O agent's ``WR_POSTED`` to
   X then makes the home send ``SNP_INV``. If its copy went to A0 at once, A0
   would answer ``RSP_I`` from IS_D, the home would write the new data, and A0
   would then install the old data. Parked until Complete, the copy follows
   the data, and A0 drops the line it just installed. The late snoop of a
   read that timed out joins no entry (see `Timeouts`_), so it is sent at
   once even while the requester's next read of the line is open, and that
   read's own snoop still joins.
4. When a snoop is processed, each target that has a REQ entry on the line is
   put in the entry's keep mask, and its invalidating response will not clear
   its bit. Such a target answers ``RSP_I`` from IS_D or IM_D and then
   installs its own data, so the bit must stay. Deciding this at the snoop
   rather than at the Count is needed because the REQ entry may have closed
   before the Count arrives.
5. A Snoop on a line with a BI entry parks until the BI closes.
6. Complete is reported when the completion's tail leaves on the requester's
   tx. Counting it earlier lets a ``BI_SNP`` or a snoop copy reach the agent
   before its data, with the agent's bit already cleared (design review
   DR-3).

Back-invalidation
~~~~~~~~~~~~~~~~~

A BI entry sends ``BI_SNP`` to each sharer of the victim, with ``src_id`` 62,
``txn_id`` holding the entry index and ``agent_mask`` the entry's tag (see
`Timeouts`_). The allocating Lookup parks
until the entry closes, then retries and finds the freed way. An agent that
holds the victim in M writes it back and answers after the ``CMP``, so the
home has the data before the filter forgets the line. Responses to a
``BI_SNP`` are ``BI_RSP`` to ID 62, and never reach a home.

An agent that is requesting the victim line itself (for example in SM_D, an
upgrade whose Lookup arrived after the victim was chosen) answers ``BI_RSP``
and moves to IM_D, and its parked Lookup then allocates the line afresh.

Filtered responses
~~~~~~~~~~~~~~~~~~

``RSP_FLT`` is a response-class message from ID 62 to the home, with the
snoop's ``txn_id``, ``addr`` and ``orig_id`` and an ``agent_mask`` bit set for
each configured agent it answers for. The requester is always among them,
because it is never a target. A home treats each masked agent as if it had
answered ``RSP_I``.

Every response a slice generates (``RSP_FLT``, ``RSP_ERR`` and ``DATA_ERR``)
leaves on the first valid candidate port of the route-table entry of its
``dst_id``. A response whose ``dst_id`` has no valid candidate is dropped and
not logged. The responses of one slice leave the slice in order, so one that
waits for the full response queue of its port holds up the slice's later
responses until that port sends.

Snoop copies
~~~~~~~~~~~~

Every copy, of a home snoop or a ``BI_SNP``, keeps the snoop's ``opcode``,
``src_id``, ``txn_id``, ``addr``, ``orig_id`` and ``agent_mask`` (the tag),
has ``dst_id`` set to the target agent's node ID and ``mcast`` set, and has
every other field zero. It leaves on the target agent's egress port, in the
snoop class, on a VC with no message open on tx.

The slice keeps a pending bit per (agent, tracker entry). Processing a snoop
sets the bits of all its targets in one cycle, and each cycle the slice sends
one copy, taking round robin an agent that has a pending bit and whose port
has room in the slice's two-slot snoop-copy queue, and for that agent its
entries round robin. A copy for a port that holds no credit therefore waits
in that port's queue, and copies for other ports and later snoops go on.
Copies of one snoop may leave their ports in any order, and copies of
different snoops to one agent may too. For example, a ``SNP_INV`` from slice 0
to A1 and a ``BI_SNP`` from slice 2 to A1 reach A1 in either order.

Agents that share an egress port each get their own copy, and their copies
take turns in that port's queues.

A cancel (see `Timeouts`_) clears the entry's pending bits and drops every
copy of the entry that is still in an egress queue. A copy that the egress
took for tx before the cancel still leaves, and its answer is late. The entry
may be loaded again with a new snoop in the cycle after the cancel, and the
new copies are not dropped.

Broadcast mode
--------------

In broadcast mode every home snoop is copied to every configured agent except
the requester, and ``RSP_FLT`` covers only the requester. Lookups, Counts,
Evict done operations and back-invalidations work as in filter mode, so every
line read while the filter is in broadcast mode is tracked. The sharer-bit
invariant (every line an agent holds has its bit set) holds only in filter
mode.

The invariant is checked where it matters, when the filter answers for an
agent. When an ``RSP_FLT`` reaches its home, no agent it covers other than the
requester may hold the line in S, E, M or SM_D. The testbench checks the
invariant at these points, in filter mode only.

An operation whose row read finds an uncorrectable way cannot trust that
row. The way is written back invalid, so a Lookup of its line allocates
afresh, and a Count or Evict done changes no bit of it. A Snoop that finds
such a row is copied to every configured agent except the requester, as in
broadcast mode, because the lost way may have held the snooped line.

The filter enters broadcast mode at reset, on an uncorrectable array error and
on a BI timeout. Only software ends it, by writing 0 to the broadcast bit of
``SF_CTRL``, and it may do so only once no caching agent holds a line it
obtained before the event. The procedure is:

1. Make every caching agent write back and invalidate its whole cache (or hold
   the agents in reset), and wait until each has reported completion.
2. After a reset of the switch, also wait for ``SF_STATUS.init_done``.
3. Write 0 to ``SF_CTRL.broadcast``.

Traffic may run throughout. Lines fetched after step 1 started are tracked
because broadcast mode keeps allocating. Right after reset no agent holds any
line, so step 1 is empty and software may end broadcast mode once the sweep is
done.

Timeouts
--------

Every entry has a timer, loaded from ``TRK_TIMEOUT`` when the entry opens.
It expires between ``TRK_TIMEOUT`` and ``TRK_TIMEOUT + 1`` ticks later. A
``TRK_TIMEOUT`` of 0 disables the timer. An
expired entry gives every missing answer up at once, so a die that stops
answering costs one logged error per transaction and never keeps an entry,
a way or a home waiting. When the timer expires the slice logs a tracker
timeout and cancels every copy of the entry that has not left on tx. Then:

* A SNP entry, or a REQ entry whose own snoop has arrived, sends the home one
  ``RSP_ERR`` (response class, from ID 62, ``status`` 3, with the snoop's
  ``txn_id``, ``addr`` and ``orig_id``) whose ``agent_mask`` covers every
  agent still in the waiting mask, whether its copy left or was cancelled.
  The home completes the transaction with an error, as `Home agents`_ says.
* A REQ entry whose own snoop has not arrived (the home is silent) sends the
  requester ``DATA_ERR`` with ``status`` 3, ``len`` of one line and zero
  payload, from ID 62 with the read's ``txn_id`` and ``addr``.
* A BI entry puts the filter in broadcast mode, because a sharer may still
  hold the victim, and frees its way, and the parked Lookup retries.
* The entry then closes, its generation advances, and the operations parked
  on it wake. An entry is therefore free again within ``TRK_TIMEOUT + 2``
  ticks of opening. The one exception is a REQ entry that waits only for its
  Complete: that wait is on the switch's own tx, which drains whenever the
  requester's link moves or is reset (a discarded completion also reports
  Complete), so the entry is logged at expiry and stays until then.

The bound holds while the slice's generated responses can leave, no entry
opened under a larger ``TRK_TIMEOUT`` is still open and the filter does not
sweep. A slice starts no operation during a sweep, timeouts and retries
included, so an entry that falls due then is handled after the sweep, which
may be up to its length (1,024 cycles at 128K entries) late. A slice frees at
most one expired entry per cycle, and under one value at most one entry
falls due per cycle, because entries open one per cycle. After a write that
lowers ``TRK_TIMEOUT``, entries opened before and after it can fall due in
the same cycle, and until the older timers have run out an entry can be
freed up to 12 ticks late (192 entries at one per cycle).

Late answers are recognised by a tag. Every copy a slice sends (home snoop
copies and ``BI_SNP``) carries the tag of its entry in ``agent_mask``: bits
7:0 hold the entry index and bits 31:8 the entry's 24-bit generation, which
advances every time the entry closes. A caching agent copies ``agent_mask``
of a copy into its answer (``RSP_I``, ``RSP_S``, ``RSP_I_DATA``,
``RSP_S_DATA`` with ``mcast`` set, and ``BI_RSP``). Homes ignore
``agent_mask`` in these responses. The ingress holds such an answer until its
slice has checked it, and then forwards it (``BI_RSP`` is consumed). An
answer whose entry is not open with that generation, or does not wait for the
answering agent, is late: the slice counts nothing and the ingress drops it
instead of forwarding it. A tag can alias only after its entry has closed
2^24 times, and every use of an entry lasts at least 8 cycles, so an answer
up to 134 million cycles (about 0.3 s at 400 MHz) late is always recognised.
An answer later than that is outside the protocol.

A home that is silent past the timeout may still answer later. Its snoop
carries the ``txn_id`` of the read that timed out, so it joins no REQ entry,
not even one of the requester's next read of the line, and is handled as any
other snoop. Its completion reaches the requester after the ``DATA_ERR``, by
the rule below, and its Complete is dropped for the same reason. A caching agent drops a
completion whose ``txn_id`` names no read it has in flight. When the switch
ends a read of line X with ``DATA_ERR`` from ID 62 with ``status`` 3, the agent
does not use that ``txn_id`` for a later read of X for 134 million cycles,
also across a reset of the agent itself (an agent that cannot keep its
retired values through its reset sends no read of a line for that long after
it). Other error completions are followed by no late message of their read,
and the snoop join and the Complete both match per line, so the rule needs
no more.

The switch keeps that order at the requester's egress. While a slice's
``DATA_ERR`` waits there to be sent, no data-class message that came through
the switch from a port starts on tx at that egress. A data message whose
header has already gone on tx finishes. The ``DATA_ERR`` is always queued
before the late completion can arrive, because the slice queues it at the
expiry, the late snoop is processed after the expiry (or it would have
joined the entry), its ``RSP_FLT`` leaves the slice after the ``DATA_ERR``,
since one slice's responses leave in order, and the home completes only
after the ``RSP_FLT``. For example, when the requester's data credit runs
out, the ``DATA_ERR`` of ``txn_id`` 21 and the home's late ``CMP_DATA`` of
``txn_id`` 21 may both wait at that egress, and the ``DATA_ERR`` is sent
first once credit comes back. The rule holds while both leave on one port,
that is while the requester's node ID has one valid route candidate. While
the data class of the port is stalled (interface specification, Credit
stall) both are discarded and the order does not apply.

A timeout is an error of a die, and the data of the line is not protected
across it. An agent whose late ``RSP_I_DATA`` is dropped has given up its
dirty data, which the home never sees. The home completes the transaction
with ``DATA_ERR`` or drops the posted write, and logs it, so software sees the
loss.

Filter pipeline
---------------

The slice pipeline has five stages: arbitrate, read, check, decide and write.
Only these stalls and rules keep it equal to the atomic operations above:

* An operation whose set is in stages 2 to 5, or whose row waits in a write
  buffer, waits in arbitrate. There is no bypass. This also holds for Count,
  Complete, Evict done and BI responses, which reach the tracker entries of
  their line.
* A read has its sub-bank's port first. A stage 5 write that meets it, or
  finds an older row waiting, joins the sub-bank's write buffer (four rows),
  and the oldest row is written in the next cycle in which the sub-bank is
  not read. A read waits one cycle only when the buffer is full and another
  write to the sub-bank comes, or when the oldest row has waited 16 cycles.
  A read waits at most four cycles in a row: while it waits, only the three
  operations ahead of it can still write, and only the four rows buffered
  when it started waiting can reach the 16-cycle bound. A Complete reads no
  row and leaves the port to the buffer.
* A sweep (after reset or ``SF_CTRL.init``) begins only when stages 2 to 5
  are empty and both write buffers have been written, and no operation is
  taken from the request until the sweep has written its last set. A row
  written after the sweep had passed it would bring back a line, and its
  sharer bits, that software has asked the filter to forget.
* A Complete takes a pipeline pass like every other operation, although it
  uses no port. It can close its REQ entry, and a close frees the entry and
  wakes the operations parked on it, which the tracker and the pending table
  do once per cycle and in order with the other operations of the line. So
  a Complete takes a cycle in which a waiting Lookup could have started.
* The tracker and the pending table are searched, allocated and changed in the
  decide stage from their current contents, not from a copy taken in the read
  stage. Operations of different sets can be one cycle apart, and a free
  entry seen in stage 2 may have been taken by the operation ahead.
* A new Lookup is taken from its input queue only if a pending-table entry is
  free for it, counting the Lookups already in the pipeline that may park. A
  retried Lookup keeps its own pending entry until it is released.

Registers
---------

The filter's registers exist only in builds with a filter. In a build without
one, the whole agent table and filter range is unmapped and answers with
``pslverr_o``.

.. list-table::
   :header-rows: 1
   :widths: 18 20 8 10 44

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200 + 4i
     - ``AGENT[i]``, i = 0 to ``NUM_AGENTS`` - 1
     - RW
     - 0
     - [5:0] node ID, [12:8] egress port, [31] valid
   * - 0x300
     - ``SF_CTRL``
     - RW
     - 0x1
     - [0] broadcast: reads the current mode, write 0 to end broadcast mode
       and 1 to enter it. [1] init: write 1 to sweep the arrays to invalid
       (interface specification, Filter sweep), reads 0.
   * - 0x304
     - ``SF_STATUS``
     - RO
     - 0x2
     - [0] init_done, [1] broadcast mode, [2] an uncorrectable error forced
       broadcast mode since the last write of ``SF_CTRL``, [3] a
       back-invalidation timeout forced broadcast mode since the last write
       of ``SF_CTRL``

Other bits read 0 and ignore writes. ``AGENT[i]`` for i of ``NUM_AGENTS`` and
above, and the rest of the range up to 0x33C, are unmapped.

Agent index i is the bit position of the agent in sharer vectors and in
``agent_mask``. An agent is *configured* when its valid bit is set and its
egress port is below ``NUM_PORTS``. The node ID identifies the agent in the
``src_id`` of its requests and responses and is the ``dst_id`` of its snoop
copies, which leave on the agent's egress port. Several agents may share one
egress port (for example two caches behind one die-to-die adapter). Each then
gets its own copy, and the copies wait for the port's snoop-copy queue in
turn. Two configured agents must not have the same node ID. The route-table
entry of a configured agent's node ID must have exactly one valid candidate,
the agent's egress port, so that completions and snoop copies to the agent
leave on one link in the order the protocol relies on (see `Ordering`_). The
node ID of a configured agent is never used by an I/O agent, and a configured
agent sends no ``RD_CUR`` or ``WR_POSTED``, because a home's snoop for such a
request would name the agent and could match the ``txn_id`` of the agent's
open read. A copy takes the
node ID and port that the table holds when the copy is sent, so software
changes the table only while no snoop is in flight, for example before it ends
broadcast mode.

Writing 1 to ``SF_CTRL.init`` also enters broadcast mode, because the swept
filter no longer knows the lines the agents hold. ``init_done`` reads 0 from
that write until every slice has finished its sweep, and after reset until
the first sweep is done. A write of 0 to ``SF_CTRL.broadcast`` before
``init_done`` is ignored. An uncorrectable error or a BI timeout in the cycle
of such a write wins, and the filter stays in broadcast mode.

The filter's correctable and uncorrectable errors are counted in
``ERR_COUNT[6]`` and ``ERR_COUNT[7]`` of the main register map, and
``TRK_TIMEOUT`` is there too.

Models
------

``make model`` runs two rumur models (Debian package ``rumur``), each compiled
with ``-O2 -mcx16`` and run with two threads. The target fails if a run
reports an error, leaves a cover point unhit or runs past 300 s. It also runs
copies of the models with one rule of this document removed and checks that
each fails with the expected message, so we know the models can see the
faults. These copies are deliberate test faults and the specification keeps
every rule.

Message model
~~~~~~~~~~~~~

The message model (``model/csw_msg.m``) has two caching agents, two lines, one
home, one I/O agent, a one-way filter, and two tracker entries. Every
operation of a slice is atomic. Each slot of the network holds at most one
message, and a second message into a busy slot is an error, as is any message
a state does not expect. The one exception is the completion slot of an agent
and line, which the home waits for, because a silent home's late completion
can still hold it when the next one is ready. The link from the switch to each
caching agent is an ordered queue across all classes. Everything else is
unordered. Each agent keeps one ``txn_id`` bit per line for its reads, which
it changes after an error completion, and the home's snoops and completions
carry it. It checks:

* a single writer per line;
* that every agent holding a line holds the last value written;
* that every held line has its sharer bit (in filter mode);
* exactly-once delivery, through the busy-slot and unexpected-message errors;
* that from every state all transactions can drain (a liveness property), and
  no deadlock.

The full product of these did not finish within five minutes, so the model is
run in six cuts:

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Cut
     - What runs
     - What it leaves out
   * - agents
     - agent 0 on line 0, agent 1 on both lines, reads, upgrades, evictions,
       writes, back-invalidation, broadcast mode
     - the I/O agent, timeouts
   * - io_write
     - agent 0 and the I/O agent's posted writes on line 0
     - agent 1, back-invalidation, ``RD_CUR``
   * - io_read
     - agent 0 on line 0, agent 1 on line 1, the I/O agent's ``RD_CUR`` on
       line 0
     - posted writes, agent 1 on line 0
   * - timeout
     - agent 0 on line 0 and agent 1 on line 1, one credit stall of agent 1's
       snoop class, and one expiry of an entry whose copy to agent 1 waits
       behind the stall
     - ``RD_OWN`` and upgrades, sharing of one line by both agents outside
       broadcast mode, a second stall or expiry, the I/O agent
   * - late
     - as timeout, without the stall, and one expiry of an entry whose copy
       to agent 1 has left, so that its answer comes late
     - as timeout
   * - silent
     - agent 0 on line 0 and agent 1 on line 1, reads, upgrades, evictions
       and writes, and one expiry of a REQ entry whose home has not snooped,
       with the home's late snoop and completion of that read coming at any
       later time
     - the I/O agent, timeouts of entries that wait for answers, stalls,
       sharing of one line by both agents outside broadcast mode

In every cut the link queue is one message deep (the order of tx is what
matters) and home transaction tags are held constant. Entry generations are
held constant except in the two timeout cuts, where they advance on every
close after the expiry. The tag of the RTL wraps only after 2^24 uses of an
entry, and the model stands for that bound with a one-bit generation and the
rule that an entry is not reopened while an answer carrying its next tag is
still out. The silent-home half of the timeout runs only in the silent cut.
There the egress of the switch holds the home's late completion while the
switch's ``DATA_ERR`` to the same agent waits, by the rule in `Timeouts`_.
The copy ``cex_silent_order`` takes that rule away and fails, because the
late data is installed after the line's way was replaced (design review
S-1). Ordered domains, poison and reset are left out. Data lost by a dropped late answer is marked in
the model, and the data checks skip that line for the rest of the run, since
the specification does not protect the data of a line across a timeout.

Pipeline model
~~~~~~~~~~~~~~

The pipeline model (``model/csw_pipe.m``) runs one slice cycle by cycle. It
has two sets of one way in one sub-bank (lines 0 and 1 share a set, line 2
has the other), two agents, two tracker entries, a two-entry pending table,
the four-row write buffer with its queue order and wait bound, and the
multicast pending bits. A Complete reads no row and leaves the port to the
buffer, as in the RTL. The arbitration priority is as above. Agents answer
every copy at once, and all home snoops are ``SNP_INV``. It checks that the
row an operation read is still the row the atomic model sees when it
decides, that a write never covers a newer row, that the rows equal the
atomic model's whenever the pipeline is empty, that no tracker entry is
allocated twice and the pending table never overflows, that the write
buffer never overruns and its oldest row never waits past the bound, and
that the pipeline always drains.

It leaves out SNP entries, broadcast mode, timeouts, LRU order across ways,
SECDED, the second sub-bank and the sweep. With two sets, at most one row waits in the
buffer at a time, because the set of a buffered row and the set of the read
that keeps it out are both busy. A second waiting row needs four sets in
flight. A cut with four sets of one line each ran to the end in about 200 s
and reached no second row either, we believe because two tracker entries
and two pending entries cannot keep four reads in flight, so it was not
kept. A buffer with more than one row in use is therefore exercised only in
the RTL simulations, under their assertions.

The sweep rule of `Filter pipeline`_ (design review R3-1) is not in the
model either. A copy with a sweep that waits for stages 2 to 5 but not for
the buffers found no error, because a single buffered row is always
written before the pipeline behind it has emptied. The late write needs
rows that outlast the pipeline, which only a buffer holding several rows
has, so the rule is checked by the ``sweep_buffered`` unit test of the slice
core and the ``coh_init_buffered`` top-level test instead. The model's wait bound is four
cycles, against 16 in the RTL, to keep the counters small.

Results
~~~~~~~

Measured by ``make model`` (states and seconds as rumur reports them, on a
shared and heavily loaded machine, so the times vary):

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Run
     - States
     - Time (s)
   * - message, agents
     - 193,654
     - 8
   * - message, io_write
     - 16,944
     - 1
   * - message, io_read
     - 334,567
     - 16
   * - message, timeout
     - 259,174
     - 9
   * - message, late
     - 576,642
     - 21
   * - message, silent
     - 431,102
     - 19
   * - pipeline
     - 64,246
     - 4

Holding snoop answers until they are counted cut the io_read cut from 2.9
million states to a third of a million. The timeout cuts were cut down to one
agent per line, because with agent 1 on both lines they ran past the five
minutes with more than six million states.

Corner cases of the requirements, each a cover point that the run must hit:

* a capacity eviction picks the line its own sharer is requesting (agents
  cut: the victim's sharer is in SM_D with its Lookup parked);
* request channels full while a back-invalidate must progress (agents cut:
  both of an agent's requests are held while its ``BI_RSP`` is in flight);
* a multicast snoop to an agent with no credit (timeout cut: one copy waits on
  the stalled port while the other has been sent and counted).

Counterexamples
~~~~~~~~~~~~~~~

Each became a directed case in ``dv/tests/cases`` and a top-level test of
the same name, except the late snoop of a silent home, which the
``late_snoop`` case of the slice core testbench checks. Two of them no
longer fail: since the ingress holds a snoop answer until its slice has
counted it, no home can move on before the Count, so a REQ entry cannot close
before the Count of a snoop on its line and an agent cannot read the line
again before its own answer is counted. With the keep mask (rule 4) or the
second condition of rule 1 removed the model now finds no error, so
``make model`` no longer runs those two copies (``cex_keep`` and
``cex_lookup`` stay defined in ``model/model.mk``). Both rules stay in the
specification as a second line of defence, and their directed tests stay.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Rule removed
     - Failure
     - Test
   * - park snoops after a read's own snoop (rule 3)
     - I/O write's ``SNP_INV`` reaches the reader before its data, stale
       ``CMP_DATA`` installed after ``RSP_I``
     - ``coh_snoop_overtakes_read_data``
   * - Complete at tx (rule 6)
     - ``BI_SNP`` passes the read data, the line is held with no bit
     - ``coh_complete_before_tx``
   * - link on release (rule 2)
     - deadlock of two reads of one port in one set
     - ``coh_link_at_arrival_deadlock``
   * - keep mask (rule 4)
     - late Count of ``RSP_I`` clears the bit of a line the agent holds
     - ``coh_count_after_release``
   * - Lookup waits for own response (rule 1)
     - agent re-reads after ``RSP_I``, the late Count clears its new bit
     - ``coh_lookup_before_own_count``
   * - expired BI entry stays allocated (the rule before the tags)
     - stale ``BI_RSP`` aliases a later BI on the same entry
     - ``coh_bi_generation_alias``
   * - tag check of late answers
     - a late ``RSP_I`` is counted by the next use of its entry and reaches
       the home as an answer to the next transaction
     - ``coh_late_answer_alias``
   * - ``txn_id`` match of a snoop joining a REQ entry (``cex_late_snoop``,
       one agent on one line)
     - a silent home's late snoop joins the requester's next read of the
       line, whose own snoop then parks for a Complete that never comes
       (deadlock)
     - ``late_snoop`` (``make unit-test UNIT=sf``) and
       ``coh_late_snoop_newer_read``
   * - same-set wait
     - lost row update of back-to-back operations on one set
     - ``coh_pipe_same_set``
   * - tracker changed in decide
     - one entry allocated to two Lookups of different sets
     - ``coh_pipe_tracker_alloc``
   * - pending-table reservation
     - pending table overflows (found with a one-entry table)
     - ``coh_pipe_pending_overflow``

The BI alias was found with a one-bit generation, and a rule that kept an
expired BI entry allocated until its answers had drained fixed it then. The
24-bit tag replaced that rule, and ``cex_tag`` checks that the model sees an
alias as soon as the tag check is removed.
