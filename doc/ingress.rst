Ingress unit
============

Each port has one ingress (``csw_ingress``). It takes flits from the port's
rx link, checks them against the credit pools, decodes and routes each
message, keeps the flits in a shared 64-flit buffer, offers whole messages
to the allocator and streams a granted message onto the fabric. It also
returns the rx credits, turns unroutable and timed-out requests into error
responses for its own egress, and reports every error it finds.

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``csw_ingress``
     - rx register, route-table read ahead, the registers in front of the
       slice operations, and the connections between the parts
   * - ``csw_route_table``
     - the unit's own copy of the route table
   * - ``csw_ingress_buf``
     - buffer RAM, free and open masks, per-slot pointers and message facts,
       freed flits per VC, fabric read
   * - ``csw_ingress_rx``
     - per-VC receive state and the decisions on each rx flit
   * - ``csw_ingress_decode``
     - malformed checks, ordered bit, output VC of an ordered message, poison
   * - ``csw_route_compute``
     - egress pick from the route-table entry and the egress credit figures
   * - ``csw_ingress_credit``
     - credit check, per-VC charges, credit return
   * - ``csw_ingress_voq``
     - virtual output queues, head age, head timeout, allocator requests
   * - ``csw_ingress_err``
     - error queue, header copy, error responses, error events
   * - ``csw_order_route``
     - routing of ordered messages: tracker lookups, wait queues and their
       release
   * - ``csw_order``
     - ordering tracker: domain entries, their counts and egress pins
   * - ``csw_order_queue``
     - per-class queues of ordered messages waiting for a tracker entry
   * - ``csw_ingress_coh``
     - slice operations, their lists and output queues, held messages,
       present only with ``FILTER`` set

Normal operation
----------------

A flit presented on rx in cycle t is registered and handled in cycle t+1.
In that cycle we check its credit, and if it opens a message we decode the
header, check it and route it. At the end of t+1 the flit is written to a
free buffer slot. A message is linked to the virtual output queue (VOQ) of
its (class, egress port) when its tail is written, so the VOQs hold only
whole messages. The head of every VOQ is offered on ``alloc_req_o`` from
registers, in cycle t+2 for a tail received in cycle t.

A grant arriving in cycle g pops the VOQ and presents the buffer read
address in the same cycle. The flits of the message then appear on
``fab_meta_o`` and ``fab_data_o`` in cycles g+1 to g+1+len, one per cycle
with no gap. A flit leaves the buffer in the cycle it appears on the fabric.

With ``GNT_REG`` set (both fabrics) the grant comes from the allocator's
registers and was decided on the offer of cycle g-1, so the head it names is
still the head of its VOQ in cycle g (Switch allocator and flat crossbar,
The grant and The border). The unit also reads ahead: while it names no
head, it names a message appended in the cycle before that is now the head
of its VOQ (the one from rx if both are), until that VOQ pops. The appends
are taken into registers as they come and checked against the heads in the
next cycle, so the read-ahead adds no logic behind the routing cycle. In a
cycle with no grant and no message to stream the buffer reads that head's
first flit, which the RAM's read register then keeps until the next read. A
grant of that head with ``fast`` set sends the head flit in cycle g itself,
with ``fab_meta_o`` formed from the grant, and the payload flits follow in
cycles g+1 to g+len. Every other grant takes the timing above. The first
stage of the multistage fabric gives its grant from registers in the same
way (Multistage fabric, Stage one and the path choice).

.. list-table:: Timing at the unit's ports
   :header-rows: 1

   * - Event
     - Cycle
   * - tail of a message on ``rx_valid_i``
     - t
   * - ``rx_flit_o`` pulse for a flit that had credit
     - t+2
   * - error event on ``err_o`` found at the header (see below)
     - t+2
   * - head offered on ``alloc_req_o``, if its VOQ was empty
     - t+2
   * - grant on ``alloc_gnt_i``
     - g, at t+2 or later (t+3 with ``GNT_REG``, t+4 from the first stage
       of the multistage fabric, which picks a head a cycle ahead)
   * - header flit on ``fab_meta_o``/``fab_data_o``, ``head`` set
     - g+1, or g for a fast grant of the head read ahead
   * - payload flit k (1 to len), ``last`` on the final one
     - g+1+k, or g+k after a fast grant
   * - earliest credit return for a flit that appeared on the fabric in cycle f
     - f+2
   * - earliest credit return for a flit dropped on arrival in cycle t
     - t+3
   * - error response on ``turn_msg_o`` for an unroutable request or snoop
     - t+4 or later

``fab_meta_o`` carries ``src_port`` = ``PORT_ID``, ``dst_port``, ``cls`` and
``vc`` from the grant (``vc`` is the output VC), ``head`` on the first flit
and ``last`` on the final one. Every offered request has ``len`` and, for an
ordered message, ``ordered`` set and ``vc`` = ``domain mod VCS_PER_CLASS``.
The ordered bit is kept only for the request and data classes. A VOQ can be
granted in consecutive cycles when its messages are single flits, because
the VOQ keeps its head and its second message in flops. With ``GNT_REG``
every VOQ also offers its second message (``next_valid``, ``next_ordered``,
``next_vc``, ``next_len``), which the allocator takes in the cycle after it
granted the head, because the head is popped only in that cycle. For the
first stage of the multistage fabric the offer also carries the pin of the
second's ordering entry (``next_pinned``, ``next_path``) and whether the
second's entry is the head's (``next_same``), which the flat allocator does
not read.

Every field of the offer leaves a register of its VOQ, because the fabric's
first stage allocates on the offer in the cycle it arrives. Each field has a
register that only the offer reads, so the queue's own logic adds no load
to the wires across the border: copies of the head's and the second's
``ordered``, ``vc`` and ``len``, and registers for ``valid``, ``pinned``,
``path``, ``next_valid``, ``next_pinned``, ``next_path`` and ``next_same``
written with the value that the state of the next cycle gives them. For the
pins and paths this is the tracker's next state (the next ``granted`` count
and path of every entry) at the entry of the head or second that the VOQ
will have, so a grant or a departure of that entry, or a new head, in the
same cycle is already included. The offer is therefore exactly what a
select of the current state would give in every cycle, and assertions in
``csw_ingress_voq`` check this. The offer registers cost
2 x (``PATH_W`` + ``VC_W`` + ``LEN_W``) + 7 bits per VOQ, and synthesis
removes those that the flat allocator does not read.

Within one VOQ messages leave in the order their tails arrived. Messages of
different VOQs are independent.

Buffer
------

The buffer is a 64 x ``FLIT_W`` one-read, one-write RAM. Beside it we keep,
in flops:

* a free mask of the 64 slots, and a register holding the slot for the next
  stored flit, picked in the cycle before as the lowest free slot (the
  second lowest if a flit is stored in that cycle), so that a slot freed in
  one cycle can be taken from the next;
* a flit-next pointer per slot, which chains the flits of a message;
* a message-next pointer per header slot, which chains messages into a VOQ
  or into the error queue;
* per header slot the message's ``len``, ordered bit, output VC, tracker
  entry, ``domain`` and ``dst_id``, and per slot the rx VC that the flit was
  charged to;
* an open bit per slot for flits of a message whose tail has not arrived.

Each VOQ keeps its head slot, its second slot, their ``len``, ordered bit,
VC and tracker entry, and its tail slot. A VOQ takes up to two messages in
one cycle: one released from a wait queue, which is linked first, and one
from rx. When a VOQ is popped the second moves up. The new
second is read from the message-next pointers in the next cycle, and until
then that read stands in for the second's flops, so no lookup sits behind
the grant. With ``GNT_REG`` the grant comes from a register early in the
cycle, so a grant's pop reads the new second at once, from the link of the
second that moves up, and the second's flops always hold the message behind
the head except in the cycle after a timeout. The offer leaves the second
out in that cycle.

The link of an appended message behind the old tail is registered and
written into the message-next pointers one cycle after the append, which
keeps the tail mux and the pointer decode out of the routing cycle. The
next-cycle read of a new second looks through that register. No link is
written behind a tail that leaves its VOQ (granted or timed out) in the
cycle of the append, because it is not needed and the slot may join the
error queue, whose own link must not meet a late one.

A flit that is accepted with credit always finds a free slot, because the
pools add up to the 64 slots and a credit is returned only after its flit
has left the buffer or was dropped.

A message of a dropped class or an unroutable response or data message is
never written. Poisoned data is rewritten as it is written: the header gets
opcode ``DATA_ERR`` and status 2, every other header field is kept (the
poison bit stays set), bits above 127 of the header flit are kept, and the
payload flits are written as zero.

Credits
-------

The pools are those of the link protocol: one dedicated credit per (class,
VC), 32 protected credits that requests may not use, and
``64 - NUM_VCS - 32`` general credits. Every credit of the allotment is in
one of three places: held by the link partner, charged to a VC for a flit
inside the unit, or owed to the partner without a flit. After reset the
whole allotment is owed. While ``link_up_i`` is low no credit is returned,
no flit is accepted and every credit the partner held becomes owed again.

A flit is accepted when ``link_up_i`` is high and the partner holds a credit
of the pool named in ``side.pool``: the VC's dedicated credit, a protected
credit for a class other than request, or a general credit. The flit is
then charged to its VC in that pool. When a flit is freed (read to the
fabric, discarded, or dropped after it was accepted), its VC's pending count
goes up. Each cycle at most one credit is returned, in this order:

#. owed dedicated credits, lowest global VC first (global VC is
   ``class * VCS_PER_CLASS + vc``);
#. owed protected credits, then owed general credits, each named with class
   response and VC 0;
#. pending credits, one VC at a time by round robin over the global VCs.
   The pool is general if the VC has flits charged to the general pool,
   else protected if it has flits charged there, else its dedicated credit.

So after the link comes up the partner sees the ``NUM_VCS`` dedicated
credits first, then 32 protected and then the general ones, one per cycle.
The first of them appears on ``rx_crd_valid_o`` in the cycle after
``link_up_i`` rises. ``rx_crd_valid_o`` and ``rx_crd_o`` are registers
without an asynchronous clear. They are cleared at clock edges by
``rst_pin_ni``, the reset of the output registers, so the credit return
changes only at clock edges, also when the reset falls between them.

Receiving messages
------------------

Each rx VC is idle, inside a message, or dropping. An idle VC takes the next
flit as a header. Inside a message, flit number ``len + 1`` must carry
``side.last`` and no earlier flit may. A dropping VC drops flits up to and
including the next flit with ``side.last``, and returns the credit of each
of them that had one.

.. list-table:: Handling of a flit (t is its rx cycle)
   :header-rows: 1

   * - Case
     - Action
     - Error event
   * - ``link_up_i`` low, or ``side.vc`` at or above ``VCS_PER_CLASS``
     - flit dropped
     - type 3 at t+2 for every such flit, header field = bits 127:0 of the
       flit
   * - header without credit
     - dropped, VC drops to ``side.last``
     - type 3 at t+2, header as received
   * - malformed header
     - dropped with its credit returned, VC drops to ``side.last``
     - type 4 at t+2, header as received
   * - unroutable response or data
     - dropped with its credit returned, VC drops to ``side.last``
     - type 0 at t+2
   * - unroutable request or snoop
     - stored and put on the error queue
     - type 0 at t+2
   * - poisoned data (data class, ``poison`` set)
     - rewritten and forwarded
     - type 1 at t+2
   * - payload flit without credit
     - message discarded, VC drops to ``side.last``
     - type 3 from the error queue, header of the message
   * - ``side.last`` early or missing
     - flit dropped with its credit returned, message discarded, VC drops
       to ``side.last`` (an early tail ends it at once)
     - type 4 from the error queue, header of the message
   * - flit of a VC that is dropping
     - dropped, credit returned if it had one
     - none

A message gives at most one event up to the point where it is dropped.
A poisoned message that is later found malformed gives both events. The
checks are made in the order of the table, so for example an unroutable
message with a malformed header is logged as malformed only. ``err_o.port``
is ``PORT_ID`` and the header in an event is always the header as received,
before any poison rewrite.

When ``link_up_i`` goes low every VC becomes idle and every partly received
message is discarded, with its credits owed. Complete messages stay in their
VOQs and in the error queue.

A header addressed to ID 63 is accepted only with ``SNP_SHARED``,
``SNP_INV`` or ``SNP_CUR``. With ``FILTER`` clear it is then routed by its
route-table entry, and with ``FILTER`` set it becomes a Snoop operation. A
header addressed to ID 62 is accepted only with opcode ``BI_RSP`` and only
when ``FILTER`` is set.

Routing
-------

Each ingress routes from its own copy of the route table
(``csw_route_table``), so that no lookup reads an array across the die. The
register block keeps the table that APB reads, and registers every write it
takes. In the cycle after the access phase it broadcasts that register on
``route_we_i``, ``route_index_i`` and ``route_entry_i`` to every ingress and
every slice, and each copy takes the write at the end of that cycle. All
copies therefore change in the same cycle, and no ingress ever routes by an
entry that another has already replaced, so the pin rule of the tracker
holds without any skew between ports.

For example, with an APB access phase in cycle a, the broadcast is on
``route_we_i`` in cycle a+1 and the copies hold the new entry from cycle
a+2. A header received in cycle a+1 is routed in a+2 by the new entry, and
one received in cycle a is routed in a+1 by the old one.

A message is routed in cycle t+1, but its route-table entry is read in
cycle t from the flit on ``rx_data_i`` and registered, so that the table mux
does not sit in front of the VOQ append. Every flit is looked up, and only a
header's entry is used. A broadcast write in cycle t is forwarded into that
register when its index matches, so the routing in t+1 sees the same table
as the wait queues, which read the copy in t+1.

A copy keeps per candidate a usable bit (valid and below ``NUM_PORTS``) and
as many port bits as ``NUM_PORTS`` needs, 1,280 registers at 16 ports and
1,536 at 32. The four slices keep a copy each for their responses.

In cycle t+1 ``csw_route_compute`` works on the registered entry. A
candidate is valid when its valid bit is set and its port is below
``NUM_PORTS``. An unordered message takes the valid candidate with the
highest ``egr_credit_i[port][class]`` of that cycle, ties to the lower
candidate index, with all six pairs of candidates compared at once. With no
valid candidate the message is unroutable. Ordered request and data
messages are routed with the ordering tracker, as below.

Ordering tracker
----------------

The tracker has eight entries, 0 to 3 for request domains and 4 to 7 for
data domains. An entry holds a key (``domain``, ``dst_id``), the egress port
the domain is pinned to, the middle path of its last grant and two counts:

* ``count``, the domain's messages linked into a VOQ and not yet gone;
* ``granted``, those of them granted by the allocator and not yet gone.

An entry is *live* while ``count`` is above zero or while an rx VC is
receiving a multi-flit message routed to it. Only live entries are matched,
and no two live entries share a key. In cycle t+1 the header of an ordered
message is compared with the four entries of its class in parallel with the
route-table read:

* a live entry with its key gives the egress (``pinned_off_table`` in the
  unit test covers a pin that the table no longer names);
* otherwise the lowest entry that is not live is opened with the first
  valid candidate, or the message is unroutable if there is none;
* with neither, or while the wait queue of its class is busy, the message
  waits (below).

``count`` goes up when the message is linked into its VOQ (at its tail), or
held for its slice, so a message dropped while it is received never counts,
and its entry is held only by its rx VC until then. ``granted`` goes up with the grant, and the grant's
``path`` is recorded. A VOQ head offered to the allocator carries ``pinned``
while the head is ordered and its entry's ``granted`` is above zero, and
``path`` from the entry. Both come from the VOQ's own offer registers,
which the tracker's next state writes (Normal operation).

Both counts go down when the egress of the entry reports the message's
departure on ``depart_i``. Each entry compares the report of its own egress
port with its key (``src_port`` equal to ``PORT_ID``, ordered, class,
``domain`` and ``dst_id``). An egress reports one departure per cycle, so
every entry sees at most one per cycle and none is lost however many
egresses report in a cycle. The match is registered and applied a cycle
later, so the count seen by a header in cycle d+2 includes a departure
reported in cycle d. ``count`` also goes down, with the same delay, when a
VOQ head of the entry is moved to the error queue by the head timeout. Both
late decrements only keep a pin a little longer.

Wait queues
~~~~~~~~~~~

Each class has a queue of ordered messages that are not yet routed, linked
through the message-next pointers. A message joins at its tail, and its
header decides whether it will: it joins when its class queue already holds
a whole message, or when no entry has its key and no entry of its class is
free. While the queue holds a message every later ordered message of that
class joins, so a domain never overtakes itself. A message still being
received for the queue does not count, because a later message of its
domain comes on the same VC and so cannot arrive before its tail.

The head's key, ``len`` and VC are kept in flops. Each cycle each head is
looked up in the tracker and its route-table entry is read, and a head is
released when its key is live without a held read (see `Slice operations`_)
or an entry of its class is free, in a cycle in which no slice release
takes the VOQ's first append port. At most one
head is released per cycle, alternating between the classes when both can
go. A released head takes its pin, or opens an entry with the first valid
candidate of the table in that cycle, and is linked into its VOQ through the
VOQ's second append port, ahead of an rx message of the same cycle. If its
entry has no valid candidate and its key is not live, it goes to the error
queue as unroutable instead, with its event logged from there (type 0) and
an error response for a request. That job uses the rx job port of the error
queue, so such a release waits for a cycle without an rx job.

A released head is offered to the allocator in the cycle after its release.
A message that joins an empty queue can be released in the cycle after it
joined, so an ordered single-flit request that waits for one cycle reaches
the allocator one cycle later than one that finds its entry.

Error queue and responses
-------------------------

Messages that need an error response or an event with their header wait in
the error queue. It is two lists linked through the message-next pointers
of the buffer, one filled from the rx path and one from head timeouts, and
it is served one message at a time, alternating between the two lists when
both hold messages. Because the lists are in the buffer they never
overflow. A message on the error queue keeps its buffer slots and credits
until its response has left and its event has been reported, so a stalled
``turn_ready_i`` holds back the link partner through its credits and never
stalls the VOQs or the fabric.

For each message the queue reads the header from a 64 x 128 copy of the
headers kept beside the buffer, reports the event, hands the response to
``turn_msg_o`` (valid is held until ``turn_ready_i``) and frees the
message's slots at one per cycle.

.. list-table:: Error responses on ``turn_msg_o``
   :header-rows: 1

   * - Message
     - ``cls``
     - ``opcode``
     - ``len``
     - ``agent_mask``
   * - ``RD_SHARED``, ``RD_OWN``, ``RD_CUR``
     - data
     - ``DATA_ERR``
     - ``LINE_FLITS``
     - 0
   * - ``CLEAN_EVICT``
     - response
     - ``CMP_ERR``
     - 0
     - 0
   * - any snoop
     - response
     - ``RSP_ERR``
     - 0
     - all 32 bits set

Every response has ``src_id`` 62, ``dst_id`` equal to the message's
``src_id``, the message's ``txn_id``, ``addr`` and ``orig_id``, status 1
for unroutable or 3 for a head timeout, and zero in every other field.
Responses leave in the order their messages entered the error queue.

``err_o`` is a register and carries one event per cycle. An event found on
the rx path in cycle t+1 always takes ``err_o`` in cycle t+2. An event from
the error queue goes through a one-entry holding register and takes
``err_o`` in the first cycle in which the rx path has none, so no event is
lost. For a flit in rx cycle t that ends a message in the error queue, the
event is on ``err_o`` in cycle t+5 at the earliest.

Head age and timeout
--------------------

Each VOQ counts the ``tick_i`` pulses seen while its current head is at the
head, saturating at 65535. The count restarts when the head changes. The
head is offered with ``aged`` set while ``AGE_LIMIT`` is not 0 and the count
is at least ``AGE_LIMIT``.

When ``HEAD_TIMEOUT`` is not 0 and a tick arrives while the count is already
``HEAD_TIMEOUT`` or more, that is on the ``HEAD_TIMEOUT + 1``-th tick, the
head is timed out. From the next cycle it is no longer offered, and in
the cycle after that it is moved to the error queue. For a tick in cycle k,
a request or snoop gets its response with status 3 on ``turn_msg_o`` in
cycle k+4 at the earliest, and the event (type 2) is on ``err_o`` in cycle
k+5 at the earliest. A timed-out response or data message
is dropped with its event only. Since ticks come every 16 cycles, the
timeout fires between ``HEAD_TIMEOUT`` and ``HEAD_TIMEOUT + 1`` ticks after
the message reached the head.

Slice operations
----------------

With ``FILTER`` set, ``csw_ingress_decode`` names the operation of each
header as the interface specification lists it (Lookup, Snoop, Count, Evict
done, BI response) and ``csw_ingress_coh`` sends them. With ``FILTER`` clear
that module is absent, ``coh_op_o`` is zero, releases are ignored and the
unit behaves as if no message made an operation.

On arrival a message with an operation is handled as below. Its header goes
into a 64 x 128 header copy inside ``csw_ingress_coh`` (a second copy beside
the one of the error queue, so the two never compete for a read port).

.. list-table::
   :header-rows: 1

   * - Operation
     - Buffer and queues
   * - Snoop, BI response
     - stored, never routed and never unroutable; the slot is freed when
       the operation is taken
   * - Lookup, Count, Evict done
     - routed (a Lookup of an ordered read through the tracker), stored and
       held at the tail; not linked into a VOQ until the verdict

Operations wait in lists linked through next pointers of their own, one for
the kinds other than Lookup and one of Lookups for each slice. A message joins
its list one cycle after the cycle that decides it, from a register in
``csw_ingress``, whether it comes from rx or leaves the wait queue, so that
neither the rx decisions nor a wait-queue release reach the list pointers.
Its hold, tracker count and held bit, and its header copy, are still written
in the deciding cycle. The slice of a Lookup is taken from its header's
``addr[1:0]`` and kept per slot, so that a read leaving the wait queue joins
the right list. A Lookup list takes up to two messages in one cycle, a read
leaving the wait queue ahead of one from rx. Each cycle one list head is
read from the header copy into that list's 2-deep output queue, the other
kinds first, and the Lookup lists round robin among those whose queue has
room (the read still on its way counts). The other kinds are offered on ``coh_op_o`` and each slice's Lookups on
``coh_lkp_o[s]``, every head held until it is taken. A Lookup queue that is
not drained therefore stops only its own list, and the port's Lookups to the
other slices and its other operations go on. A message whose tail is on rx
in cycle t has its operation offered in cycle t+5 at the earliest.

A single port can feed one slice at two Lookups in three cycles, because a
header read reaches its output queue two cycles after the read starts and
the queue holds two. Several ports, or Lookups to several slices, keep the
read busy every cycle.

Each slot has a generation bit, sent with the operation. A verdict in cycle
r is registered, compared with the held bit and the generation of its slot
in cycle r+1, and a match is linked into the message's VOQ in cycle r+2
through the first append port, which the wait queues then leave for a
cycle. The message is offered in cycle r+3, and the slot's generation flips.
A verdict that matches no held message does nothing. A drop verdict for a
Count puts the message on a discard queue, linked through the same next
pointers (the message has left its operation list by then), and a walk
frees its flits one per cycle from cycle r+2, returning their credits.
Operation frees and discard frees use separate ports, so the per-VC free
count of the credit unit is four bits wide.

With ``FILTER`` set the decode ignores the ordered bit of a data message
with ``mcast`` set, and the tracker ignores departures of such messages, so
the egress needs no knowledge of the rule.

An ordered caching read that is held sets the held bit of its tracker
entry. While it is set, the entry still pins, but a later ordered request of
the domain waits in the wait queue, and the queue's head is not released.
The release of the read clears the bit. A read that leaves the wait queue
sends its Lookup then, through the Lookup list of its slice (ahead of a read
from rx in the same cycle), and is held like one from rx.

Known limitations
-----------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - the tracker lookup, the rx decisions and the VOQ append sit in one
       cycle (``make synth SYNTH_TOP=csw_ingress`` with the coherent build's
       parameters misses 2.5 ns by 110 ps with estimated wires, and with the
       pooling build's by 140 ps, from the rx registers or
       ``egr_credit_i`` into the VOQs' aged flags; the layout estimate of
       those runs meets it by 7 ps and 5 ps)
     - the unit run takes every input as late as a link input. The VOQ
       append is on the zero-load path, so no register can be added there
       without a cycle of latency. The full builds were not run after this
       change
   * - an error-queue event can be delayed without bound by a flit on rx
       with an error in every cycle
     - rx events take ``err_o`` first so that none is lost
