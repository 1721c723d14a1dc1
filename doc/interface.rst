Cochineal-SW interface specification
====================================

Cochineal-SW is a coherent chiplet switch. Every die-to-die link of a server
package lands on one of its ports, and each port moves one flit per cycle in
each direction. A message enters on a port's receive side (rx), is routed by
its destination ID to an egress port, crosses the fabric and leaves on that
port's transmit side (tx). Flow control is by credits in both directions.
This document gives everything that can be seen at the ports and registers.
The coherence protocol and the snoop-filter behaviour are specified in
``coherence.rst``.

Builds and parameters
---------------------

Both builds come from one source. The top module is ``csw_top``, and
``csw_coherent`` and ``csw_pooling`` wrap it with the shipped parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Coherent build
     - Pooling build
   * - ``NUM_PORTS``
     - 8 to 32
     - 16
     - 32
   * - ``VCS_PER_CLASS``
     - 1 to 4
     - 2
     - 2
   * - ``FLIT_W``
     - 256 or 512
     - 512
     - 256
   * - ``FABRIC``
     - 0 (flat) or 1 (multistage, 16 or 32 ports)
     - 0
     - 1
   * - ``SF_ENTRIES``
     - 0 (no filter) or 16K to 512K
     - 128K
     - 0
   * - ``NUM_AGENTS``
     - 4 to 32
     - 16
     - unused

``NUM_VCS`` is ``4 * VCS_PER_CLASS``. A line is 512 bits, so a line of data is
``512 / FLIT_W`` payload flits (``LINE_FLITS``).

Ports
-----

All signals but ``rst_ni`` are synchronous to ``clk_i``. Every output of the
switch changes only at a rising edge of ``clk_i``, also when ``rst_ni`` falls
between edges (``pslverr_o`` is gated by ``psel_i`` and ``penable_i`` and
follows them as well), and the link partner and the APB master must likewise change
their outputs, ``link_ready_i`` among them, only at rising edges. Per-port
signals are unpacked arrays indexed by port number. The structures are
defined in ``csw_pkg``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - clock, 400 MHz target
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low, may fall at any time
   * - ``link_ready_o[p]``
     - out
     - 1
     - switch side of port p is out of reset and ready for credits
   * - ``link_ready_i[p]``
     - in
     - 1
     - link partner of port p is ready for credits
   * - ``rx_valid_i[p]``
     - in
     - 1
     - a flit is presented on port p rx
   * - ``rx_data_i[p]``
     - in
     - ``FLIT_W``
     - flit data; a header flit holds the header in bits 127:0
   * - ``rx_side_i[p]``
     - in
     - ``side_t``
     - class, VC within the class, last, credit pool
   * - ``rx_crd_valid_o[p]``
     - out
     - 1
     - the switch returns one credit to the partner of port p
   * - ``rx_crd_o[p]``
     - out
     - ``crd_t``
     - class, VC and pool of that credit
   * - ``tx_valid_o[p]``
     - out
     - 1
     - a flit is presented on port p tx
   * - ``tx_data_o[p]``
     - out
     - ``FLIT_W``
     - flit data
   * - ``tx_side_o[p]``
     - out
     - ``side_t``
     - class, VC, last and pool of the tx flit
   * - ``tx_crd_valid_i[p]``
     - in
     - 1
     - the partner returns one credit to the switch
   * - ``tx_crd_i[p]``
     - in
     - ``crd_t``
     - class, VC and pool of that credit
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data
   * - ``pstrb_i``, ``pprot_i``
     - in
     - 4, 3
     - accepted and ignored; every write writes the whole word
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 ready and error
   * - ``irq_o``
     - out
     - 1
     - level interrupt, any enabled error status bit set

There are no valid/ready handshakes on the links. A flit is presented for one
cycle and must be taken, which is what the credits guarantee.

Reset and link start
--------------------

The block has one clock and one reset. The logic enters reset as soon as
``rst_ni`` falls, and ``rst_ni`` is synchronized inside the block for its
release, which takes effect two cycles after ``rst_ni`` rises. A reset loses
every message inside the switch and clears every register to its reset value.
While the block is in reset no port accepts a transfer. From the cycles
given below until the release, no credit is returned and ``tx_valid_o``,
``link_ready_o`` and ``pready_o`` are low. ``rst_ni`` must be held low across
at least two rising edges of ``clk_i``, with the clock running.

The registers that drive the outputs take no asynchronous clear. At each
rising edge they load what the logic behind them presents, which is idle
once that logic is in reset, and from a copy of ``rst_ni`` brought onto the
clock through two synchronizer flops they are also cleared at edges. If
``rst_ni`` falls in cycle k (between the edge that starts cycle k and the
next):

.. list-table::
   :header-rows: 1

   * - Cycle
     - Outputs
   * - k
     - unchanged, as loaded at the edge that started cycle k
   * - k+1
     - ``tx_valid_o``, ``rx_crd_valid_o``, ``link_ready_o``, ``pready_o``
       and ``irq_o`` low, unless ``rst_ni`` fell so shortly before the edge
       that the reset had not yet cleared the logic behind the registers (then
       any value)
   * - k+2
     - those five low
   * - k+3 to the release
     - every output low or zero, except ``tx_data_o``, which keeps its last
       value

A transfer in either direction in the cycle before ``link_ready_o`` is first
seen low is lost with the reset. The partner ignores ``tx_valid_o`` and
``rx_crd_valid_o`` in that cycle and from then on, and a flit it presents in
that cycle is dropped like every other message inside the switch. For
example, if ``rst_ni`` falls in the middle of cycle 100 while a data message
is presented on tx, the tx flit of cycle 100 is the one loaded at the edge
that started it, ``link_ready_o`` and ``tx_valid_o`` are low from cycle 101,
and the partner drops the flit of cycle 100 with the rest of the message.

``link_ready_o[p]`` rises at most four cycles after ``rst_ni`` rises and stays
high until the next reset. A port's link is *up* while both
``link_ready_o[p]`` and ``link_ready_i[p]`` are high. Each end holds its
transmit credit counters at zero and returns no credit while the link is
down. Once the link is up, the receiver returns its whole allotment (see
below) at one credit per cycle, starting at most three cycles after the link
came up, and the sender may send as its credits arrive. So the two ends of a
link can leave reset at different times, and a partner that was reset alone
lowers ``link_ready_i[p]`` and is granted the switch's allotment again when
it raises it.

The switch samples ``link_ready_i[p]`` in one register, and every use of
the partner's level inside the switch comes from it, so the switch sees the
link go down one cycle after the partner's level falls. If the level falls
in cycle t, the switch may still present tx flits in cycles t+1 and t+2 and
return a credit in cycle t+1. From t+3 on it presents no tx flit and from
t+2 on no credit until the link is up again. The partner ignores all of
them, also when its own level has risen again by then. The credit is not
lost, because the switch grants it again after the link comes up. A message
whose header the switch presented on tx up to cycle t+2 is lost with the
link. These are the messages that won the tx pick up to cycle t, which the
switch could not yet know to hold back. Every flit that wins the pick is
presented, so no message leaves its queue without its header being seen on
tx.

When a link goes down while the switch is running:

* the switch discards the rest of each message whose header it has already
  sent on that tx, so the partner never sees payload without its header;
* it discards each partly received message on that rx;
* complete messages held in the switch for that port are kept and are sent
  once the link is up again (messages of a class whose credits have stalled
  at that port are discarded instead, see `Credit stall`_);
* credits that the partner held are granted again after the link comes up,
  together with the credits of flits freed meanwhile.

A flit presented on rx while the link is down, or in the first cycles after
reset before any credit was returned, has no credit. It is dropped and logged
as a flit without credit. An APB access started in the first cycle after reset
is held by ``pready_o`` low until the block is out of reset, and then
completes normally.

Link protocol
-------------

Both directions of every port use the same protocol, and the switch plays
both roles: receiver on rx and sender on tx.

Messages and flits
~~~~~~~~~~~~~~~~~~

A message is one header flit followed by ``len`` payload flits. Only the data
class has payload (``len`` 1 to 4). Every other class has ``len`` 0. A line
of data is ``LINE_FLITS`` payload flits. ``side.last`` is set on the last flit
of a message and on no other. Every flit of a message carries the same class
and VC in its sideband.

Flits of different VCs may interleave on a link. Flits of one VC never do:
once a message's header is sent on a VC, that VC carries only that message
until its tail.

Credit pools
~~~~~~~~~~~~

A receiver owns a 64-flit buffer and grants credits from three pools.

.. list-table::
   :header-rows: 1

   * - Pool
     - ``pool`` value
     - Size
     - Who may use it
   * - Dedicated
     - 0
     - 1 flit for each (class, VC)
     - that VC only
   * - Protected
     - 1
     - 32 flits
     - snoop, response and data classes
   * - General
     - 2
     - ``64 - NUM_VCS - 32`` flits
     - every class

So the allotment is 24 general credits in the coherent build (8 VCs), 28 at 8
ports with one VC per class, and 16 with four VCs per class. Both directions
use the same allotment.

Because requests never take the protected pool, requests that stall at a
receiver can hold at most the general pool and their own dedicated credits.
The snoop, response and data classes then still have the 32 protected credits
and their dedicated ones, so a link whose requests are blocked moves at least
33 flits of those classes per credit round trip. With the 40-cycle round trip
that the buffer is sized for, that is 33 flits every 40 cycles (82% of the
link) in every build.

The sender keeps a dedicated counter per VC and one counter each for the
protected and general pools. For each flit it spends the flit's dedicated
credit if it holds it, otherwise a protected credit if the class is not
request, otherwise a general credit, and names the pool in ``side.pool``.
The switch as sender starts a message on tx only when the credits it holds
cover every flit of the message, so a message it starts is never stalled
by credits. While a class of the port is held for credit, the other classes
start messages under the stricter rule of `Credit hold`_.

The receiver returns at most one credit per cycle, naming a pool and a
(class, VC). A dedicated credit names its own VC. For protected and general
credits the (class, VC) is informational, apart from the credit-stall timer,
which reads the class (see `Credit stall`_). The receiver counts, per VC, the
buffered flits charged to each pool. When a flit of VC v leaves its buffer it
returns a general credit if v still has flits charged to the general pool,
else a protected credit if v has flits charged to the protected pool, else
v's dedicated credit. The order in which pending credits are returned is
free.

A flit whose named pool has no credit outstanding at the receiver (a
dedicated flit while its VC's credit is not held by the sender, a protected
flit of the request class, or a pool whose credits are all charged) is a
flit without credit. The switch drops it, and if it belongs to a message,
the whole message is dropped. Only the first flit without credit of a
message is logged; the rest of the message is dropped without an event (a
flit presented while the link is down is logged on its own).

A credit returned on tx that would take a counter above its allotment (a
second dedicated credit for one VC, or more than 32 protected or more than
the general allotment) is a credit overflow. The switch drops that credit and
logs it.

Header
~~~~~~

The header is in bits 127:0 of a message's first flit, laid out as
``csw_pkg::hdr_t``. Bits above 127 of a header flit are carried through
unchanged.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 4:0
     - ``opcode``
     - message opcode; bits 4:3 give its class
   * - 10:5
     - ``dst_id``
     - destination node ID
   * - 16:11
     - ``src_id``
     - source node ID
   * - 28:17
     - ``txn_id``
     - transaction ID, chosen by the source
   * - 68:29
     - ``addr``
     - line address
   * - 71:69
     - ``len``
     - payload flits, 0 to 4
   * - 72
     - ``ordered``
     - message belongs to an ordering domain
   * - 76:73
     - ``domain``
     - ordering domain
   * - 77
     - ``poison``
     - payload is poisoned
   * - 79:78
     - ``status``
     - 0 OK, 1 unroutable, 2 poisoned, 3 timeout
   * - 85:80
     - ``orig_id``
     - original requester ID (snoops and their responses)
   * - 117:86
     - ``agent_mask``
     - agents covered by a filtered or error snoop response
   * - 119:118
     - ``granted``
     - granted line state of a completion (I, S, E, M)
   * - 120
     - ``mcast``
     - message is a copy of a multicast snoop, or answers one
   * - 127:121
     - ``rsvd``
     - carried unchanged

Node IDs are 6 bits. ID 63 is the broadcast snoop destination and ID 62 is the
switch itself, which is the source of every message the switch generates and
the destination of back-invalidate responses.

Opcodes
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Class
     - Code
     - Opcode
     - Use
   * - request
     - 0
     - ``RD_SHARED``
     - caching read for a shared copy
   * - request
     - 1
     - ``RD_OWN``
     - caching read for ownership, always returns data
   * - request
     - 2
     - ``RD_CUR``
     - non-caching read of current data
   * - request
     - 3
     - ``CLEAN_EVICT``
     - eviction of a clean line
   * - snoop
     - 8
     - ``SNP_SHARED``
     - home snoop, downgrade to shared
   * - snoop
     - 9
     - ``SNP_INV``
     - home snoop, invalidate
   * - snoop
     - 10
     - ``SNP_CUR``
     - home snoop, current data without state change
   * - snoop
     - 11
     - ``BI_SNP``
     - back-invalidate snoop from the switch
   * - response
     - 16
     - ``RSP_I``
     - snoop response, line now invalid
   * - response
     - 17
     - ``RSP_S``
     - snoop response, line now shared
   * - response
     - 18
     - ``RSP_FLT``
     - filtered snoop response from the switch
   * - response
     - 19
     - ``CMP``
     - completion without data
   * - response
     - 20
     - ``BI_RSP``
     - back-invalidate response, to ID 62
   * - response
     - 21
     - ``RSP_ERR``
     - error snoop response from the switch
   * - response
     - 22
     - ``CMP_ERR``
     - error completion without data from the switch
   * - data
     - 24
     - ``RSP_I_DATA``
     - snoop response with dirty data, line now invalid
   * - data
     - 25
     - ``RSP_S_DATA``
     - snoop response with dirty data, line now shared
   * - data
     - 26
     - ``CMP_DATA``
     - completion with data
   * - data
     - 27
     - ``WRITE_BACK``
     - eviction of a dirty line
   * - data
     - 28
     - ``WR_POSTED``
     - posted write, no completion
   * - data
     - 29
     - ``DATA_ERR``
     - error completion with zeroed data

A header is malformed when its opcode is not in this table, its opcode class
differs from ``side.cls``, its ``len`` breaks the class rule, ``side.last``
is not set exactly on flit ``len + 1``, it is addressed to ID 62 with an
opcode other than ``BI_RSP``, or to ID 63 with an
opcode other than ``SNP_SHARED``, ``SNP_INV`` or ``SNP_CUR``. A malformed
message is dropped and logged. When ``side.last`` arrives early, that flit
ends the dropped message. When it is missing at flit ``len + 1``, the switch
drops flits of that VC up to and including the next flit with ``side.last``.

Routing and ordering
--------------------

A message is routed once, in the cycle after its header is received. The
route table has one entry per destination ID with four candidate egress
ports and a valid bit each. Candidates whose port number is ``NUM_PORTS`` or
above are treated as not valid. A destination with no valid candidate is
unroutable.

An unordered message goes to the valid candidate with the most downstream
credit for its class, as published by the egresses, and ties go to the lowest
candidate index.

A route-table write takes effect for messages routed from the second cycle
after its APB access phase, that is for headers received on rx from the
cycle after the access phase on. A message routed in the cycle after the
access phase, or earlier, uses the old entry. Every rx port sees the write
in the same cycle.

Snoops addressed to ID 63 go to the snoop filter in a build that has one and
are multicast as ``coherence.rst`` describes (see `Messages that visit a
slice`_). In a build without a filter, ID 63 is routed by its route-table
entry like any other ID, and messages to ID 62 are malformed.

Ordering domains
~~~~~~~~~~~~~~~~

A request or data message with ``ordered`` set belongs to the ordering domain
(rx port, class, ``domain``, ``dst_id``). The ordered bit is ignored in the
snoop and response classes. The switch presents the messages of a domain on
tx in the order their headers were received, and always on tx VC ``domain mod
VCS_PER_CLASS`` of the class, whatever VC they arrived on. A source must send
every message of a domain on one rx VC; if it does not, the order of that
domain is not kept.

Order is kept only within a domain. Two domains, even of one source and
destination, are independent, and order across classes is never kept,
because a data message must be able to pass a blocked request. Two unordered
messages of one source, class and destination may leave in either order.

A domain is *in flight* from the cycle its first message is routed until no
routed message of it is left in the switch. A message stops counting when its
tail has been presented on tx, when it is discarded after a head timeout, or
when its egress discards it because the egress link went down or the credits
of its class stalled (see `Credit stall`_). Each rx port
tracks at most four request domains and four data domains in flight at a
time.

Routing of ordered messages follows these rules:

#. While its domain is in flight, an ordered message goes to the egress port
   of that domain (the domain is *pinned*), whatever the route table says
   now. This holds across any number of route-table writes, and even when
   the entry has no valid candidate left.
#. When its domain is not in flight, an ordered message goes to the first
   valid candidate of the route-table entry as it is when the message is
   routed, and the domain is pinned to that port. With no valid candidate it
   is unroutable.
#. The pin lasts until the domain has drained. A domain whose last message
   had its tail presented on tx in cycle d is still pinned for a header
   presented on rx up to cycle d, and is routed by the table for a header
   presented on rx in cycle d+2 or later. A header in cycle d+1 may see
   either.

For example, port 3 receives ordered requests A1, A2 and A3 of domain 5 to
node 9, whose entry names port 6. A1 and A2 are waiting for the link of port
6 when software rewrites entry 9 to name port 7. A3, and every later message
of the domain received before A1 and A2 have left, also goes to port 6 and
leaves after A2. A message of the domain received after A3 has left goes to
port 7. A message of domain 6 to node 9 that is not in flight goes to port 7
at once.

Waiting for a tracker entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An ordered message waits unrouted at its ingress when its domain is not in
flight while four other domains of its class from its rx port are, or, in a
build with a filter, when its domain has a caching read that its slice has
not yet released (see `Messages that visit a slice`_). It waits in a
per-port, per-class queue of ordered messages, and while that queue is not
empty every later ordered message of that class received on that port joins
it behind, even one whose domain is in flight and holds no read. Unordered
messages and the other classes of the port are never held up by it.

Whenever the head of the queue can be routed by the rules above (its domain
is in flight and holds no unreleased read, or its domain is not in flight
and fewer than four domains of its class are), it is routed, with the route
table as it is then, and leaves the queue. The queue is
served in order, so messages of one domain stay in order and a message in
the queue never passes an earlier one of its class. A message waiting in
this queue is not at the head of a virtual output queue and is not subject
to the head timeout. The queue holds whole messages, so a multi-flit data
message joins it only once its tail has arrived.

The queue moves again once a domain of its class has drained. A domain
drains as its egress sends. Its messages that wait at the head of a virtual
output queue are discarded by the head timeout, and those already granted
into the egress wait there until the partner returns credit or the
credit-stall timer of their class fires. For example, with four request domains pinned to
an egress whose partner has stopped returning credit, every later ordered
request of the port waits in the queue, and none of them times out. Once
``CRD_TIMEOUT`` ticks have passed without a credit, the request class of
the port stalls, the pinned messages are discarded and answered with error responses, the four
domains drain, and the waiting requests are routed by the table as it is
then.

In the pooling build an ordered message also keeps the middle path of its
domain while an earlier message of the domain has been granted and has not
yet left (its tail presented on tx, or discarded at its egress), and
chooses afresh once none has. A message that keeps a fenced path waits at
its queue head, where the head timeout can discard it. So a fenced middle
element holds a domain back until the domain's messages that crossed it have
left their egress, also while one of them waits in the egress buffer for its
link.

Messages that visit a slice
---------------------------

In a build with a filter (``SF_ENTRIES`` not 0) the ingress turns some
messages into operations for the slice of their line, which is picked by
``addr[1:0]``. The ingress recognises them by their header alone, after the
malformed checks, as this table gives. Every other message is routed as
above.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Message on rx
     - Operation
     - What happens to the message
   * - ``RD_SHARED`` or ``RD_OWN``
     - Lookup
     - routed on arrival, then held until its slice releases it, and only
       then queued for its egress
   * - ``SNP_SHARED``, ``SNP_INV`` or ``SNP_CUR`` to ID 63
     - Snoop
     - consumed; the slice sends the copies and ``RSP_FLT``
   * - ``RSP_I`` or ``RSP_S`` (response class), ``RSP_I_DATA`` or
       ``RSP_S_DATA`` (data class), each with ``mcast`` set
     - Count
     - routed on arrival, then held until its slice has counted it;
       forwarded, or discarded when the slice finds it late
   * - ``CMP``
     - Evict done
     - routed on arrival, then held until its slice releases it
   * - ``BI_RSP`` to ID 62
     - BI response
     - consumed

The switch itself never sends ``CMP``, and homes send it only to complete a
``CLEAN_EVICT`` or a ``WRITE_BACK``, so every ``CMP`` is taken as the
completion of an eviction. A ``BI_RSP`` to any other ID, and a snoop response
without ``mcast``, is routed like any message and makes no operation.

The operation carries the header as received, before a poison rewrite, so a
poisoned ``RSP_I_DATA`` still counts and is delivered as ``DATA_ERR``. A
message that is dropped on arrival (malformed, without credit, unroutable
response or data, or partly received) makes no operation. An unroutable
``RD_SHARED`` or ``RD_OWN`` is answered with an error completion as in
`Errors`_ and makes no Lookup, because it never reaches a home.

A held message is not at the head of a queue, so the head timeout does not
apply to it. Held messages are kept when the rx link goes down and are lost
with a reset, like every complete message. A released message leaves on tx
with the same latency as any message queued at that time. A snoop answer
that the slice finds late is discarded without an error event, and its
credits are returned.

In a build with a filter, a data message with ``mcast`` set is a snoop
answer and is never ordered, whatever its ``ordered`` bit says. Its
ordering fields are carried unchanged.

An ordered ``RD_SHARED`` or ``RD_OWN`` keeps its domain in flight while it is
held, and until it is released the later ordered requests of its domain wait
in the queue of `Waiting for a tracker entry`_. An ordered read that waits
in that queue sends its Lookup only when it leaves the queue. For example,
with the Lookup queue of slice 0 full, an ordered read of domain 1 to slice
0 is held, a posted write of domain 1 joins the queue, and an ordered read
of domain 2 to slice 1 joins behind it, so that read's Lookup waits for the
first read's release.

Operations to the slices
~~~~~~~~~~~~~~~~~~~~~~~~

Each ingress has two kinds of operation output to the port-to-slice network.
``coh_op_o`` (``coh_op_t``) with ``coh_op_ready_i`` carries Snoop, Count,
Evict done and BI response. ``coh_lkp_o[s]`` (``coh_op_t``) with
``coh_lkp_ready_i[s]``, one for each slice s, carries only the Lookups whose line is in slice s
(``addr[1:0]`` equal to s). A verdict input, ``coh_rel_i`` (``coh_rel_t``),
completes the set. These are internal to the switch, between the ingress and
the slices, and are given here because the two sides are built apart.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``valid``
     - an operation is offered
   * - ``kind``
     - ``COP_SNOOP``, ``COP_COUNT``, ``COP_EVICT_DONE`` or ``COP_BI_RSP`` on
       ``coh_op_o``, and ``COP_LOOKUP`` on every ``coh_lkp_o[s]``
       (``COP_COMPLETE`` comes from the egress)
   * - ``port``
     - the rx port (``PORT_ID``)
   * - ``slot``, ``gen``
     - buffer slot of the message's header and its generation bit; a verdict
       must echo both (meaningful for Lookup, Count and Evict done only)
   * - ``hdr``
     - the header as received on rx

An operation is transferred in a cycle in which its output's ``valid`` and
ready are both high, so up to five operations can leave a port in one cycle,
one on each output. An offered operation stays on its output, unchanged,
until it is transferred. An output that is not taken holds up none of the
others, so a slice whose Lookup queue is full never delays the port's Lookups
to the other slices or its other operations. The network must accept an
operation on ``coh_op_o`` within a bounded time whatever the state of the
Lookup queues, and must give its verdict on a Count in bounded time, because
a message's slots are kept until then and the port's rx stops once its
buffer is full.

Operations on ``coh_op_o`` leave a port in the order of their messages'
arrival. The Lookups of one port to one slice leave in the order they were
made. A caching read makes its Lookup when its tail arrives, or, for an
ordered read that waited for a tracker entry, when it leaves the wait queue,
and when both happen in one cycle the read from the wait queue goes first.
Lookups to different slices may leave in any order, and so may a Lookup and
an operation of another kind. For example, port 2 receives ``RD_SHARED`` of
a line in slice 0 and then ``RD_OWN`` of a line in slice 1 while the Lookup
queue of slice 0 is full. The ``RD_OWN`` Lookup is transferred first, and the
``RD_SHARED`` Lookup follows once slice 0 has room. An operation is offered at
the earliest five cycles after its message's tail was presented on rx.

The order across slices does not touch ordering domains. A held ordered read
keeps every later ordered request of its domain unrouted until its release
(see `Messages that visit a slice`_), so a domain never has more than one
Lookup made and not yet released.

A verdict on ``coh_rel_i`` names a buffer slot and a generation bit, and
``drop`` says whether the held message is forwarded (0) or discarded (1). It
is applied when a message held in that slot was offered with that generation
bit, and it is ignored otherwise, so a stale or repeated verdict does no
harm. A slice sends a verdict only after the message's operation has been
transferred. Only a Count can be discarded: a verdict with ``drop`` set for a
held Lookup or Evict done forwards it. The generation bit of every slot is 0
after reset and flips every time a verdict is applied to the slot. At most one verdict arrives per
cycle. A forwarded message is offered to the allocator at the earliest
three cycles after its verdict was presented, so a released single-flit read
leaves on tx at the earliest six cycles after its verdict, when its path is
idle.

Filter sweep
~~~~~~~~~~~~

After a reset, and after every write of 1 to ``SF_CTRL.init``, each slice
sweeps its filter bank to invalid. A write of 1 to ``SF_CTRL.init`` stops
every slice from taking operations in the second cycle after the write's
access phase. An operation that a slice took before that finishes first,
and so does the write of its filter row, also when the row was waiting for
its RAM, so no line tracked before the write is valid after the sweep. Each
slice then writes two sets per cycle, which takes ``SF_ENTRIES / 128``
cycles (128 cycles at 16K entries, 1,024 at 128K and 4,096 at 512K), and
starts taking operations again in the cycle after its last set.
``SF_STATUS.init_done`` reads 0 from the cycle after the write until every
slice has finished, which is at most ``SF_ENTRIES / 128 + 20`` cycles after
the write. After a reset the sweep starts when the reset ends and
``init_done`` reads 0 until it is done.

While a slice sweeps it takes no operation of any kind, and nothing is lost
or discarded. Lookups, Snoops, Counts, Evict done operations, BI responses
and Completes wait in their ports and in the operation network, and the
messages they stand for stay held: a caching read is released, a snoop
answer forwarded or dropped and a ``CMP`` delivered only after the sweep.
A port whose own Complete queue holds two, after the operation network has
taken the earlier ones, starts no new flit on tx until the sweep ends (see ``coherence.rst``, Operations from the ports),
and a port whose next operation on ``coh_op_o`` is for a sweeping slice
holds its later operations on that output, to every slice, behind it.
Operations parked in the slice before the write are retried only after the
sweep, and a tracker entry that falls due during the sweep is timed out
after it, so a timeout can come up to the sweep's length late. The tracker
entries and parked operations themselves are kept by a sweep. Software
normally writes ``SF_CTRL.init`` only while no caching traffic runs, and
ends broadcast mode afterwards as ``coherence.rst`` (Broadcast mode) says.

Performance
-----------

A single-flit message that finds its path idle and its egress holding
credit is presented on tx five cycles after it was presented on rx (a flit on
rx in cycle t leaves on tx in cycle t+5). A multi-flit message is forwarded
once its tail has arrived, so its header leaves five cycles after its tail
arrived, and its flits then leave one per cycle while credit lasts. In the
flat crossbar the grant reaches the rx port from a register a cycle after it
is made, and a header leaves without waiting for that cycle only when its rx
port has read it ahead: the rx port does so for a message that arrives in an
empty queue while it has no other header read ahead and no message to move,
and the grant allows it when neither the rx port nor the egress moved a
message in the cycle before. All of this holds at zero load. Any other
message leaves a cycle later than these figures. In the flat crossbar the
messages of one rx port or to one egress still follow each other at one flit
per cycle. In the multistage fabric a stream of messages from one rx port
that is held to one path out of the first stage, as an ordered domain's is,
may lose a cycle now and then, because the credit loop of a link out of the
first stage is a cycle longer than its queue cap covers. An
ordered message has the same latency, unless it waits for a tracker entry.
In the multistage fabric (``FABRIC = 1``) a single-flit message takes ten
cycles (t+10), and a message with n payload flits leaves 10 + 2n cycles after
its tail arrived, because each of the two buffered stages also waits for the
tail. The requirements' targets are at most 6 cycles in the coherent build and 10 in
the pooling build, and at least 80% of port bandwidth accepted under uniform
random traffic with sinks always ready. That traffic is measured as follows.
Every port offers a new message in every cycle in which fewer than 24 of its
messages wait to be sent, the class is drawn uniformly from the four, the
opcode uniformly from the class's opcodes and the destination uniformly from
all ports, a data message has 1 to 4 payload flits, and no message is
ordered or poisoned. In the coherent build no caching agent is configured,
so each ``RD_SHARED`` and ``RD_OWN`` makes a Lookup that its slice releases
at once, and the load includes no caching read with its tracker entry,
home snoop and Complete.

The snoop filter's target is one lookup per bank per cycle, sustained on a
conflict-free stream. A stream of caching reads (``RD_SHARED`` and
``RD_OWN``) is conflict-free when:

* the reads in flight at any time are to different sets (line address bits
  ``SET_W + 1`` to 2, ``coherence.rst``), so no two of them share a line;
* no other transaction on the line of a read in flight is in flight, so the
  read's own Lookup, snoop, answers and Complete are the only operations on
  its line;
* the consecutive Lookups of each slice alternate between the two
  sub-banks of its bank, that is between even and odd values of line
  address bit 2.

Sequential lines meet the third condition: the lines n, n+1, n+2 and so on
are spread over the four slices by address bits 1:0, so each slice sees
every fourth line and bit 2 alternates. A stream whose Lookups in one slice
all have the same bit 2 is not conflict-free, since each of its Lookups
reads and writes one one-port RAM, and it runs at about half a Lookup per
bank per cycle.

On a conflict-free stream every slice takes one operation in every cycle in
which an operation for it is waiting at its inputs, outside a sweep. So a
burst of Lookups offered to a slice at one per cycle or faster is taken at
one per cycle, and on whole read flows the slice makes one pipeline pass
per cycle. A caching read takes three passes (its Lookup, the home's snoop
and its Complete), and each answer to a snoop copy one more, so on whole
read flows with no sharer a bank carries one read every three cycles.

A blocked home holds up only its own requests. Take an egress port that
returns no request credit for as long as the test runs, while every other
sink is always ready. Each other port first sends 8 requests to the blocked
port and then offers single-flit requests at the full rx rate, spread
uniformly over every egress port except its own and the blocked one. From
2,000 cycles after the first request to the blocked port, every other egress
port must present at least 0.4 request flits per cycle on tx, averaged over
any window of 2,000 cycles. Snoops, responses and data meanwhile keep moving
to every port, the blocked one included, at the rates of the credit pools.
This also holds once the blocked port's request timer has fired (see `Credit
stall`_), because only the request class of that port stalls. Its requests
are then discarded and answered with error responses, and its other classes
keep sending with their credit.

A destination that takes no request may hold up exactly three things:

* its own requests;
* the request VCs of an ingress whose shared buffer its requests have
  filled. Such an ingress has spent its general pool and the dedicated
  credits of its request VCs on requests for the blocked destination, so
  its partner can send no further request on rx, to any destination, until
  the blocked destination takes requests again;
* the ordered requests of an rx port whose four request-class domains in
  flight are all pinned to the blocked destination. A new ordered request
  of that port then waits unrouted in its wait queue, and every later
  ordered request of the port waits behind it, as `Waiting for a tracker
  entry`_ describes, even one for another destination.

Apart from these, nothing that the switch has accepted on rx for another
destination waits for the blocked one. Every such
message, of any class and from any port, is delivered as if the blocked
destination had sent no credit stall, apart from sharing link and buffer
bandwidth with the traffic that is still moving. The rule holds for any
number of requests to the blocked destination, and in both fabrics.

Egress arbitration
------------------

Each egress picks the next tx flit by deficit round robin over the four
classes, with a weight in flits per round for each class from
``CLASS_WEIGHT``, then round robin over the VCs of the chosen class that can
send. A VC can send when it holds a buffered flit and either has a message
open on tx or holds credit for the whole of its next message, within the
rule of `Credit hold`_ below. A weight of 0
acts as 1. Messages the switch generates (error responses and, in filter
builds, snoop copies and filtered responses) take a VC of their class that
has no message open on tx, so they never split another message. While the
switch's ``DATA_ERR`` of a tracker timeout waits at an egress, no data
message from a port starts there (coherence specification, Timeouts).

The switch takes messages into each egress by the same weights: apart from
heads older than the limit of ``AGE_LIMIT`` (Where requests meet), the
classes that have messages waiting for an egress are granted into it by
deficit round robin in flits with the weights of ``CLASS_WEIGHT``, in both
fabrics. So the weights decide the tx shares of the classes that have
traffic for a congested egress. When several classes have messages waiting
for one egress in every cycle, and its partner returns every credit at
once, each of those classes gets its weight over the sum of the weights of
those classes (a weight of 0 counting as 1) of the egress's tx flits,
within 2 percentage points, with ``AGE_LIMIT`` 0, or at least its reset
value where each class comes from one rx port. The shares are counted over
2,000 cycles or more, and over at least 100 times the largest of those
weights, that start at least 300 cycles after the classes began waiting and
no earlier than the last write of ``CLASS_WEIGHT`` took effect at the egress
(see below). For example, with ``CLASS_WEIGHT`` = 0x04030201 and all four
classes waiting, requests, snoops, responses and data get 10%, 20%, 30% and
40% of the tx flits.

In the flat crossbar, where a class comes from several rx ports and
``AGE_LIMIT`` is not 0, each of those ports also sends a message whenever its
head has waited ``AGE_LIMIT`` ticks, because such a head goes ahead of the
class order. A class of small weight can then take far more than its share.
For example, with ``CLASS_WEIGHT`` = 0x01FFFFFF and the reset ``AGE_LIMIT``
of 16 ticks (256 cycles), data messages of one payload flit from four rx
ports take about 8 flits in every 256 cycles, which is 3.1% of the tx flits
against 0.13% by their weight. In the multistage fabric such a head goes
ahead only in the first stage, and the elements count its age again in
element ticks (Where requests meet), so no share is given there for this
case.

A write of ``CLASS_WEIGHT`` reaches the tx pick of every egress and the flat
crossbar in the cycle after its access phase, and the stages of the
multistage fabric a cycle later, where the queue caps act on the new class
shares from 36 cycles after the access phase. Every deficit round robin that
applies the weights keeps its deficits through idle cycles and across the
write, and takes the new weights only when it starts its next round. So a
write takes effect at an egress once each of these that its traffic passes
has ended the round under way, and in the multistage fabric no earlier than
36 cycles after the access phase. Let S be the sum of the weights that such
a round began with (a weight of 0 counting as 1). Counted from the cycle
after the access phase:

* the round of the grants into the egress ends after at most S + 4 flits
  granted into it by the class order, because a data message granted while
  its class has less deficit left than the message has flits overdraws it,
  by up to four flits;
* the round of the tx pick ends after at most S flits on tx;
* in the multistage fabric, the round of each first-stage path and of each
  middle-element output ends after at most S + 4 flits that it grants by the
  class order, whatever their egress.

A message of a head older than the limit is granted ahead of the class
order, so its flits do not count in the first and last of these bounds,
while the tx pick counts every flit. A round can end sooner, when a class
without deficit left is taken while no class with deficit is offered, and
after a reset no round is under way. For example, after 0x010101FF is
written over 0x01FFFFFF (S = 766), the old round at an egress can run for up
to 770 more flits granted into it, however long the switch was idle before
the write, and in that time snoops and responses can take up to 255 flits
each. In the flat crossbar with ``AGE_LIMIT`` 0, an egress that holds no
flit at the write and sends only messages from rx ports has taken the write
once it has sent S + 4 flits after the access phase.

Credit hold
~~~~~~~~~~~

A message starts only when the credit the switch holds covers all its
flits, so smaller messages of other classes or VCs could take each credit as
it comes back and keep a larger one waiting. The credit hold bounds that
wait. Here a header *waits* while it is at the head of its VC queue at the
egress with no message open on that VC on tx, or is a generated message at
the head of its queue there. It is *short* while it waits and the credit
held does not cover its message. A credit that class c *may spend* is a
general credit, a protected credit if c is not the request class, or a
dedicated credit of a VC of class c.

* Each VC, and the generated messages of each class, count the credits
  returned on tx that their class may spend in cycles in which their header
  is short. The count restarts whenever no header waits there. Once a count
  has reached 8 and its header is still short, its class is *armed*.
* At most one class of a port is *held* at a time. When none is, one of the
  armed classes that is not stalled and whose timer has not fired becomes
  held, taken in round robin.
* While the request class is held, a message of another class starts only
  if the shared credit held, less the payload flits still owed by started
  messages, covers its own flits besides a dedicated credit and one more.
  While the switch holds no general credit, covering its own flits is
  enough.
* While the snoop, response or data class is held, a message of another
  class starts only if it is a single flit on a dedicated credit of its VC.
  While data is held, a data header starts only once the shared credit
  held, less the payload flits still owed, also covers the longest data
  message waiting at the egress, counting a generated data message there as
  five flits.
* The hold ends in the cycle after a header of the held class starts on
  tx, after the held class has nothing waiting at the egress, after its
  credit-stall timer fires, and when the link goes down.

Messages already open on tx keep going through a hold, and the class weights
apply to everything that may start. While the credit held covers the
messages waiting, no header is short and no class is armed.

Take a port whose partner returns, at least once every T cycles, a credit
that class c may spend, and let W be the sum of the four class weights (0
counting as 1). If no other class of the port is armed or held, a short
header of class c is presented on tx within the following number of cycles
from the cycle it became short:

.. list-table::
   :header-rows: 1

   * - Class c
     - Bound in cycles
   * - snoop, response
     - ``15 T + 2 W + 6``
   * - data
     - ``(8 + 7 n) T + n (2 W + 6)``, with n = ``VCS_PER_CLASS + 1``,
       because the other data heads of the port may go first, one at a time
   * - request
     - ``(11 + 4 VCS_PER_CLASS) T + 2 W + 6``, because payload flits of
       data messages started before the hold may still take general credit

Each other class that is armed meanwhile can be held once ahead of class c,
for at most its own bound, or until its credit-stall timer fires if its
partner stops returning credit that it may spend. A data header from a port
also waits for every ``DATA_ERR`` of a tracker timeout that is queued at the
egress, and for the generated responses queued ahead of those.

The bound counts from the cycle in which the header is short at the egress.
How long the message takes to get there is given in `Where requests meet`_,
and in the multistage fabric it includes the waits of the middle and output
elements, where an older-than-limit head of any class takes its turn with
the other classes of its element input.

Errors
------

.. list-table::
   :header-rows: 1

   * - Error
     - Type
     - Response
   * - Unroutable destination
     - 0
     - request: error completion to the source on the rx port it came from,
       ``DATA_ERR`` with ``LINE_FLITS`` zero payload flits for
       ``RD_SHARED``, ``RD_OWN`` and ``RD_CUR``, ``CMP_ERR`` for
       ``CLEAN_EVICT``; snoop: ``RSP_ERR`` to the snoop's source with all 32
       bits of ``agent_mask`` set; response or data: dropped
   * - Poisoned data (``poison`` set on a data-class header)
     - 1
     - delivered to its destination as ``DATA_ERR`` of the same ``len`` with
       zero payload and status 2; every other header field is kept
   * - Head timeout
     - 2
     - a message that has been at the head of its queue for ``HEAD_TIMEOUT``
       ticks is discarded and answered as unroutable, with status 3
   * - Flit without credit
     - 3
     - dropped, with the rest of its message
   * - Malformed header
     - 4
     - dropped
   * - Credit overflow on tx
     - 5
     - credit dropped
   * - Filter correctable error
     - 6
     - corrected, counted
   * - Filter uncorrectable error
     - 7
     - filter enters broadcast mode
   * - Tracker timeout
     - 8
     - see ``coherence.rst``
   * - Credit stall on tx
     - 9
     - the port stops sending and discards what is queued for it; a
       discarded request or snoop is answered as after a head timeout (see
       `Credit stall`_)

An error response generated by the switch has ``src_id`` 62, ``dst_id`` equal
to the ``src_id`` of the message that caused it, the same ``txn_id``,
``addr`` and ``orig_id``, ``status`` 1 (unroutable) or 3 (timeout), and zero
in ``ordered``, ``domain``, ``poison``, ``granted``, ``mcast``, ``rsvd``, and
in ``agent_mask`` except for ``RSP_ERR``. It leaves on the port on which the
message arrived. Error responses do not hold up other traffic of their port.

One tick is 16 cycles. A head timeout fires between ``HEAD_TIMEOUT`` and
``HEAD_TIMEOUT + 1`` ticks after the message reached the head of its queue
with all its flits received. A queue head is the oldest message of one
(rx port, class, egress port).

Every error is logged: the status bit of its type is set, its counter is
incremented, and, if the capture is empty, the capture takes its type, port
and header, and for a credit stall its class (see `Credit stall`_). When several errors occur in one cycle all are counted. The one
captured is the one from the lowest-numbered rx port, then the lowest tx
port, then the slices.

Poisoned data is logged when its header flit is received with credit,
passes the checks of the header flit itself, and is not found unroutable on
arrival, whatever happens to the rest of the message. A poisoned message that
is later dropped because ``side.last`` is misplaced, that is cut short by its
link, or that waits for a tracker entry and is then unroutable is therefore
logged once, though it is never delivered.

Credit stall
~~~~~~~~~~~~

Each tx port has a credit-stall timer per class, which finds a link partner
that has stopped returning the credit of a class while its link stays up.
The timer of class c counts ticks (the 16-cycle tick of the head timeout)
and restarts from zero in every cycle in which one of these holds:

* the link of the port is down;
* the partner returns a credit on tx that names class c, of any pool and VC,
  or a shared credit that class c may spend: a general credit, or a
  protected credit if c is not the request class, whatever class it names
  (a credit dropped as a credit overflow counts too);
* a flit of class c is presented on tx;
* nothing of class c waits at the port's egress for tx: it holds no flit of
  a class-c message, and no message of class c that the switch generates for
  the port (error response, snoop copy or filtered response) is at the head
  of its queue there;
* in a filter build, the port's tx is held while the Completes of its
  departures wait for their slices;
* class c of the port is stalled.

So the timer of a class runs only while that class has something to send,
sends nothing and hears of no credit that names it or that it could spend.
A returned dedicated credit restarts only the timer of the class it names.
For example, a partner that keeps answering snoops and returning their
dedicated and protected credit but holds every request flit it was sent
stops the request timer from restarting once no general credit comes back,
while the timers of the classes that can use the protected pool keep
restarting.

A shared credit restarts every class that may spend it, because a message
can wait for credit while the partner is alive. For example, a data
message of four payload flits needs five credits at once. While
single-flit responses take each protected credit as it comes back, the
data message keeps waiting, but every protected credit that is returned
restarts the data timer, so the data class of a live partner does not
stall, and the credit hold (`Egress arbitration`_) makes the responses
leave the returned credit to the data message after eight of them, so it
leaves within the bound given there. Messages for the port that wait at VOQ
heads meanwhile are still subject to the head timeout.

When ``CRD_TIMEOUT`` is not 0 and a tick arrives while the count of class c
is already ``CRD_TIMEOUT`` or more, the timer of class c *fires*, so it fires
between ``CRD_TIMEOUT`` and ``CRD_TIMEOUT + 1`` ticks after its last restart.
From the cycle after that tick the port starts no new message of class c on
tx, and messages of class c already open on tx are sent to their tails.
Class c of the port is then *stalled* from cycle s, the earliest cycle from
the second after the tick on such that no flit of class c is presented on tx
in cycles s - 1 and s and no message of class c is open on tx in cycle
s - 1. If the port was sending nothing of class c, s is the second cycle
after the tick. If before s the timer of class c restarts (for example a
credit that names class c or that it may spend is returned, or a flit of
class c is presented on tx), the class does not stall and goes on as
before. Only class c is affected. The other classes keep sending, and
their timers keep running and may fire later, so several classes of a port
can be stalled at once. A write of
``CRD_TIMEOUT`` is used from the second cycle after its access phase, and
changes nothing for a class that is already stalled.

A stalled class presents nothing on tx, and the port publishes zero credit
in that class, so an unordered message of the class goes to another valid
candidate whenever one has credit. Credits that the partner returns are
counted as usual, whatever class they name, because the protected and
general pools are shared with the classes that still send, and a credit
beyond the allotment is still a credit overflow. The egress discards the
messages of the stalled class instead of sending them: those queued there
when the class stalled, every message of the class granted to the port while
it is stalled (ordered messages of domains pinned to it, and messages that
the route table still sends to it), and the messages of the class that the
switch generates for it.

The discards of all stalled classes share one slot every 8 cycles, given to
the ports with a stalled class in turn, and a slot discards one flit. A port
sends nothing else on tx in a cycle in which it discards, so a discard costs
the classes that still send one tx cycle in 8 at most. A slot is given only
while every port has room for another error response in its queue (two
entries), so a port discards at least one flit every ``8 * s`` cycles while
``s`` ports have a stalled class, unless a port with a slow partner holds
back the error responses. Messages that wait at a VOQ head for a stalled
class keep moving into its egress as it discards, and some of them may
reach the head timeout first (type 2). The source gets the same error
response either way.

A discarded message that came through the switch counts as sent: it stops
counting for its ordering domain, so a domain pinned to the port drains, and
in a filter build it makes the Complete that a delivered message would. In
addition:

* it is logged as a credit stall (type 9) with the stalled port, the tx
  flag, the message's class, and its header as it was forwarded (so poisoned
  data has its rewritten header);
* a request or a snoop is answered with the error response that a head
  timeout gives it (status 3), which leaves on the port the message arrived
  on. If the class of the response is stalled at that port too, the response
  is discarded there without an event;
* a response or data message is dropped, with its event only.

A generated message is discarded without an event or a response.

The stall of each class is logged once, as a credit-stall event with the
port, the tx flag, the class and a zero header. It is logged in the first
stalled cycle unless a credit overflow or a discard of another class is
logged by the port in that cycle, and otherwise in the first cycle after
that in which neither is. The class discards nothing before its event is
logged. A stall of a class that discards n messages that came through the
switch therefore adds n + 1 to ``ERR_COUNT[9]``. The stall event of a class
shows in ``ERR_STATUS``, ``ERR_COUNT`` and the capture from the fourth cycle
after the cycle in which it is logged. Bit p of ``CRD_STALLED`` is
set while port p has at least one stalled class. The register does not say
which classes, and the capture of the stall events gives the first.

No message is cut on tx by a stall. A message that the switch has started
on tx holds credit for all its flits and is sent to its tail before its
class stalls, so no message of the class is open on tx when it stalls. A
multi-flit message that reaches a stalled class is discarded whole.

A stalled class comes back only through its link. When the partner lowers
``link_ready_i[p]``, the switch sees the link go down one cycle later, and
that ends the stall of every class of the port in the cycle after, when bit
p of ``CRD_STALLED`` clears. From then on the port behaves as any port whose
link is down: messages that reach its egress are kept, and once the link is
up again the partner grants its allotment and they are sent. Credits
returned during the stall do not end it, whatever class they name.
Messages discarded during the stall are not sent again.

For example, with ``CRD_TIMEOUT`` at 4, port 5 holds ordered requests of
domain 2 from port 1, and the partner of port 5 keeps every request it gets
while it goes on answering snoops and returning response and data credit.
About 64 cycles after the last request flit on tx, or the last credit naming
the request class, the request timer of port 5 fires, the request class of
port 5 stalls and the port logs one event naming port 5 and class 0. Each
queued request leaves port 1 as ``DATA_ERR`` with status 3 and is logged,
the domain drains, and the next ordered request of domain 2 is routed by the
table. Snoops, responses and data for port 5 are sent to its partner as
before, and traffic of other ports is not held up. When the partner of port
5 retrains its link, port 5 sends requests again.

Snoop copies at a port without snoop credit
"""""""""""""""""""""""""""""""""""""""""""

In a filter build, a snoop copy of a multicast waits at each target port
only for that port's own credit, so the copies to the other targets leave as
usual. A copy to a port whose partner returns no credit naming the snoop
class, and whose shared credit does not cover it, waits in its slice's queue
at that egress, and its snoop timer runs from the cycle the copy (or an
earlier waiting snoop) reaches the head of the queue. The transaction then
ends in one of two ways, by whichever timer runs out first:

* The snoop timer fires and the snoop class of the port stalls. The copy is
  discarded at the port without an event or a response, and its slice treats its agent as
  one that does not answer. When the tracker entry's timer expires, the
  slice logs a tracker timeout (type 8) and sends the home ``RSP_ERR``
  covering that agent, and the home completes the transaction with an error
  (``coherence.rst``, Timeouts). Every other transaction that needs that
  agent ends the same way while the snoop class of the port is stalled.
* The tracker entry's timer expires first. The slice cancels the copy, which
  leaves the egress queue unsent, and the home gets ``RSP_ERR`` as above. If
  no other snoop waits at the port, the snoop timer restarts and the class
  does not stall.

The stall comes first when ``CRD_TIMEOUT + 1`` ticks, counted from the copy
reaching its egress queue head, end before ``TRK_TIMEOUT`` ticks counted
from the entry opening. For example, with ``CRD_TIMEOUT`` at 4 and
``TRK_TIMEOUT`` at its reset value, a copy that reaches its egress within a
few hundred cycles of the lookup ends in the stall. The same-address
transactions behind the entry wait for it as for any open entry, until the
tracker timeout closes it.

Registers
---------

The APB4 slave answers every access in its first access cycle (``pready_o``
high with ``penable_i``) once the block is out of reset. A read returns
each register as it is in the read's setup cycle. Unmapped addresses
answer with ``pslverr_o`` high, read data 0, and no effect. Writes to
read-only registers are ignored without error. Bits outside the fields
read 0 and ignore writes. The C header
``include/csw_regs.h`` gives every offset and field.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x43535701
     - identification
   * - 0x004
     - ``BUILD0``
     - RO
     - build
     - [5:0] ``NUM_PORTS``,
       [10:8] ``VCS_PER_CLASS``, [12] flits are 512 bits, [13] multistage
       fabric, [21:16] ``NUM_AGENTS`` (the parameter's value, also in a
       build without a filter, where it is unused)
   * - 0x008
     - ``BUILD1``
     - RO
     - build
     - [9:0] ``SF_ENTRIES`` in units of 1024, 0 for no filter
   * - 0x020
     - ``CLASS_WEIGHT``
     - RW
     - 0x04040404
     - [8c+7:8c] weight of class c in flits per round (see `Egress
       arbitration`_ for when a write takes effect)
   * - 0x024
     - ``AGE_LIMIT``
     - RW
     - 0x10
     - [7:0] ticks at a queue head after which a head goes ahead of the class order
       and round robin in allocation (element ticks in the fabric elements,
       see Where requests meet); 0 disables
   * - 0x028
     - ``HEAD_TIMEOUT``
     - RW
     - 0x1000
     - [15:0] head timeout in ticks; 0 disables
   * - 0x02C
     - ``TRK_TIMEOUT``
     - RW
     - 0x1000
     - [15:0] tracker timeout in ticks; mapped and read-write in every
       build, used only in builds with a filter
   * - 0x034
     - ``CRD_TIMEOUT``
     - RW
     - 0x1000
     - [15:0] credit-stall timeout of every tx port and class in ticks; 0
       disables (see `Credit stall`_)
   * - 0x038
     - ``CRD_STALLED``
     - RO
     - 0
     - bit p set while tx port p has a stalled class; bits of ports the build
       does not have read 0
   * - 0x040
     - ``ERR_STATUS``
     - RW1C
     - 0
     - bit t set by an error of type t; an error in the cycle of the clearing
       write leaves its bit set
   * - 0x044
     - ``ERR_IRQ_EN``
     - RW
     - 0
     - bit t enables type t onto ``irq_o``
   * - 0x048
     - ``ERR_CAP_INFO``
     - RO, bit 31 RW1C
     - 0
     - [3:0] type, [8:4] port, [9] 0 for rx and 1 for tx or slice, [11:10]
       class (type 9 only, 0 otherwise), [31] capture valid; writing 1 to bit
       31 empties the capture
   * - 0x050 to 0x05C
     - ``ERR_CAP_HDR0`` to ``3``
     - RO
     - 0
     - captured header, bits 31:0 at 0x050 up to bits 127:96 at 0x05C
   * - 0x080 + 4t
     - ``ERR_COUNT[t]``, t = 0 to 9
     - RW
     - 0
     - [15:0] saturating count of type t; any write clears it, and a clear
       wins over an error in the same cycle
   * - 0x100 + 4d
     - ``ROUTE[d]``, d = 0 to 63
     - RW
     - 0
     - [4:0] candidate 0, [9:5] candidate 1, [14:10] candidate 2, [19:15]
       candidate 3, [23:20] valid bit of candidates 0 to 3. A read returns
       the value written at once, and routing takes a write from the second
       cycle after its access phase (see `Routing and ordering`_)
   * - 0x200 + 4i
     - ``AGENT[i]``, i = 0 to ``NUM_AGENTS`` - 1
     - RW
     - 0
     - filter builds, see ``coherence.rst``
   * - 0x300
     - ``SF_CTRL``
     - RW
     - 0x1
     - filter builds, see ``coherence.rst``
   * - 0x304
     - ``SF_STATUS``
     - RO
     - 0x2
     - filter builds, see ``coherence.rst``
   * - 0x340
     - ``FENCE``
     - RW
     - 0
     - multistage builds: bit m fences middle element m, m = 0 to
       ``NUM_PORTS/8 - 1``; higher bits read 0. From the second cycle after
       the write, no new message enters a fenced element, and every message
       already granted into it is delivered once. See ``fabric.rst``.
   * - 0x344
     - ``FENCE_EMPTY``
     - RO
     - one bit per element
     - multistage builds: bit m set while middle element m holds no flit and
       none is on its way to it. After a write sets bit m of ``FENCE``, bit m
       rises within 528 cycles, provided that the element's outputs find
       downstream room for every flit; each cycle an output waits for room
       adds to the bound.
   * - 0x400 + 8p
     - ``PORT_RX_FLITS[p]``
     - RW
     - 0
     - every flit presented on port p rx with credit, also the flits of a
       message that is then dropped, wrapping; any write clears
   * - 0x404 + 8p
     - ``PORT_TX_FLITS[p]``
     - RW
     - 0
     - flits presented on port p tx, also those that the partner ignores
       after lowering its link, wrapping; any write clears

Ranges of units that a build does not have, and port counters of ports the
build does not have, are unmapped.

Where requests meet
-------------------

* Several rx ports with messages for one egress in the same cycle: one is
  granted, and the order between ports is free. Each rx port offers one of
  its queue heads per cycle, taking the egress ports in round-robin order,
  and each egress grants one of the ports that offer to it. A head older than
  ``AGE_LIMIT`` ticks is offered and granted ahead of all others. With
  ``AGE_LIMIT`` not 0, such a head that in every cycle has room in its
  egress buffer, with neither its rx port nor its egress moving another
  message, is granted within ``NUM_PORTS * NUM_PORTS`` cycles in the flat
  crossbar, unless an older-than-limit head of another class from the same
  rx port to the same egress is granted in its place. Such heads take turns
  by class, so at most three are granted in its place, each starting the
  count again. A head older than the limit that has room in its egress
  buffer whenever that egress moves no message is granted within
  ``NUM_PORTS * 5 * (NUM_PORTS + 1)`` cycles in the flat crossbar, however
  its rx port and egress are kept busy by other messages, if it is the only
  older-than-limit head from its rx port to that egress, and within four
  times that otherwise. In the multistage fabric (``FABRIC = 1``) the first
  stage gives the same kind of bound to an rx port and the middle path that
  an ordered head keeps while its domain is in flight (section Ordering
  domains). Such a head older than the limit, whose path has room for it
  whenever that path moves no message, is granted onto the path within
  ``8 * 6 * 9`` = 432 cycles in both multistage builds, however its rx port
  and the path are kept busy by other messages, counted from the first cycle
  in which it is older than the limit, if no other head from the same rx
  port that may take the path is older than the limit. The path has room
  when its middle element is not fenced, the middle element's input buffer
  on that path has credit for the head's VC, and the head's (class, egress)
  queue and its egress port's queues in that buffer are below their caps
  (a queue's cap is its class's share of the port's room, which depends on
  the class weights and on the classes present, as the fabric document's
  Queue caps section gives). A head that lacks room in a cycle in which its path moves no message starts
  the count again. Older-than-limit heads of other classes from the same rx
  port that may take the path take turns with it by class, and it is then
  granted within ``4 * 432`` = 1,728 cycles, if no other head of its own
  class from that rx port is older than the limit. An unpinned head older
  than the limit may take every path whose middle element is not fenced,
  and it has the same bounds on any one of those paths on which it has room
  whenever that path moves no message and whose queues for it are below
  their caps in every cycle.
  The middle and output elements take it on from there. Once a message is
  at the front of its (class, egress) queue in an element and older than
  the limit there, it is granted within ``4 * 8 * 360`` = 11,520 cycles in
  a middle element and ``4 * 360`` = 1,440 cycles in an output element, however
  other rx ports' messages keep the element busy, provided it has room
  whenever its element output moves no message. Room there means credit for
  a VC of its class (its own VC if it is ordered) in the buffer behind the
  output and, behind a middle element, its queue and its egress port's
  queues in that buffer below their caps. The other older-than-limit
  messages of its class at the front of their queues on the same element
  input, for the same element output, must have room at the same times. A
  cycle without room while the output moves no message starts the count
  again. An element counts a message's age from the cycle it reached the
  front of its queue in element ticks, one in every eight ticks of the
  timer on a phase common to all elements, so it is older than the limit
  there after ``AGE_LIMIT`` element ticks, which is between
  ``8 * (AGE_LIMIT - 1) + 1`` and ``8 * AGE_LIMIT`` ticks
  (``fabric.rst``, Aged heads in the elements, gives the reason).
* Messages of several classes for one egress: the egress weights decide, as
  section Egress arbitration says. In a cycle in which several classes are
  offered to one egress, heads older than the limit go first, then
  the classes in the order of the egress's deficit round robin, round robin
  among ports within a class. An rx port with heads of several classes for
  one egress offers them in the same order, and its heads older than the
  limit in turns by class.
* Messages from several rx ports on one egress VC: whole messages, never
  interleaved.
* Generated messages and fabric messages at one egress: the order between
  them is free, and neither splits the other.
* A route-table write and a message being routed by that entry: as in Routing.
  A write never moves a domain that is in flight.
* An error and the clearing write of its status bit or counter: the status
  bit stays set, and the counter clear wins.
* A credit return on tx that names class c or that class c may spend, and
  the firing of that port's class-c timer: the credit wins, and the timer
  restarts. A dedicated credit that names another class does not stop the
  firing, and neither does a protected credit of another class for the
  request class.
* A credit return and tx flits: the switch registers its choice of the next
  tx flit, so a credit returned on tx in cycle t is first spent by a flit
  presented in cycle t+2. The pool named by the flit in cycle t+1 follows the
  credits held before the return.
