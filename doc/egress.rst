Egress
======

Each port has one egress (``csw_egress``). It takes at most one flit per
cycle from the fabric, keeps it in a per-VC queue of a shared 64-flit buffer,
and sends at most one flit per cycle on tx. It holds the downstream credits
of the link, picks the next tx flit by class weight and VC round robin, and
merges the messages that the switch generates. The link rules it follows are
in the Cochineal-SW interface specification (Link protocol, Egress
arbitration).

The unit is split into four submodules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``csw_egress_buf``
     - 64 x ``FLIT_W`` RAM, free map, per-VC linked queues
   * - ``csw_egress_credit``
     - downstream credit counters, reservation, overflow check, credit figure
   * - ``csw_egress_arb``
     - deficit round robin over classes, round robin over the VCs of a class
   * - ``csw_egress_gen``
     - two-entry queues for generated messages and the pick per class

``csw_egress`` itself holds the open-message state of each VC, the read
stage, the tx register and the departure report.

Buffer
------

Every flit that arrives from the fabric is written into the RAM slot picked
from the free map, whether or not it is later linked. A flit that goes to tx
straight from the fabric register is not linked, so its slot stays free.
Otherwise the slot is appended to the queue of the flit's VC. The
next-pointer array, the per-slot source port and, for each link, the ``len``
field of the following flit are kept in flops, so the header length at the
head of every queue is known without a RAM read.

The write slot is picked a cycle ahead: the lowest slot that is free and is
not the one being written, registered. A popped slot goes back to the free
map in the cycle after its pop and joins the pick in the cycle after that.
That is early enough, because its buffer credit reaches the allocator two
cycles after the pop and no flit granted on it can arrive sooner.

Each queue keeps its head and its second slot in flops, with their ``len``
fields and source ports, and the slot after the second is read from the
next-pointer flops before the pop arrives. The tx pick reaches the buffer as
one-hot push and pop vectors per VC, so within the cycle a pop only moves
the second up in its own VC and steers the RAM read address. This keeps the
pointer lookup out of the cycle of the pick, which is the longest path of
the egress.

The allocator reserves buffer room for each message it grants, so the egress
never refuses a flit. It only asserts that a free slot exists and that the
fabric delivers each VC header first and contiguous.

A buffer credit goes back to the allocator on ``buf_crd_o`` (registered,
naming class and VC) for every flit that is read for tx, bypassed or
discarded. All three come from the single winner of a cycle, so there is at
most one credit per cycle and no credit queue is needed. This is asserted.

Tx path and latency
-------------------

Every cycle one winner is chosen, and it does one of the following:

.. list-table::
   :header-rows: 1

   * - Winner
     - Tx register loaded
     - Fabric register to tx pins
   * - Flit in the fabric register whose VC queue is empty, in a cycle in
       which nothing else can send (bypass)
     - end of this cycle
     - 1 cycle
   * - Head of a VC queue (RAM read)
     - end of next cycle, from the read stage
     - at least 2 cycles
   * - Flit of a generated message
     - end of next cycle, from the read stage
     - not applicable

So a flit that reaches the egress in cycle t+4 of the zero-load pipeline is
on tx in cycle t+5. Reads can be issued back to back, so a backlog leaves at
one flit per cycle. A bypass is only allowed while the read stage is empty,
because both would load the tx register at the same edge. Note that when a
VC's backlog ends in a read and the next flit arrives to an empty queue in
the following cycle, that flit is written and read (one cycle lost on tx)
rather than bypassed.

The fabric flit arrives from a register in the last fabric stage (the
crossbar or the output element) across the die, so it takes no part in the
arbitration. The arbiter sees only the buffered and generated flits, whose
requests come from registers. A bypass goes in a cycle in which the arbiter
has no winner, the read stage is empty, the flit's VC has no queued flit and
its class is allowed by the discard slot (section Credit stall) and not
stalled. A flit of a stalled class is always queued and discarded from the
queue in a later slot, because only the read stage marks a discard void, and
an assertion (``StalledNoBypass``) checks that no such flit bypasses. A header
must also fit, which is the room flag of its class selected by the header's
``len`` and the VC's dedicated credit, as for a queue head. A payload flit
must continue the fabric message open on its VC. Every term except the
flit's class, VC, ``head`` bit and ``len`` comes from registers, so the
arriving flit meets only the decode that selects one flag and the muxes of
the tx register. A bypassed flit is charged to its class in the deficit
round robin as a lone request would be, and the VC pointer of its class
does not move. At zero load nothing else can send, so every flit that finds
its queue empty is bypassed as before. Under load a buffered flit wins the
cycle and the arriving flit is queued, which costs no tx cycle because the
winner fills it.

Every flit that wins the tx pick is shown in the tx register, also when
``link_up_i`` has fallen in between (see Link down), and a discard never is.
``tx_valid_o`` and ``tx_side_o`` are cleared synchronously by ``rst_pin_ni``,
the reset of the output registers, so they change only at clock edges.
``tx_flit_o`` is ``tx_valid_o``. Its data bits are steered by the read stage alone (fabric
data when the read stage is empty) and also load a fabric flit that goes to
the buffer, so the wide data mux does not wait for the tx pick. The data is
only meaningful while ``tx_valid_o`` is high.

Downstream credits
------------------

The counters follow the link protocol:

.. list-table::
   :header-rows: 1

   * - Counter
     - Allotment
     - Used by
   * - dedicated, one per VC
     - 1
     - that VC
   * - protected
     - 32
     - snoop, response and data
   * - general
     - ``64 - NUM_VCS - 32`` (24 at 8 VCs, 28 at 4, 16 at 16)
     - every class

Each tx flit spends its VC's dedicated credit if held, else a protected
credit if the class is not request and one is held, else a general credit,
and ``tx_side_o.pool`` names the pool. The pool is chosen, and the counter
lowered, in the cycle the flit is loaded into the tx register, not when it
wins. So a credit returned in cycle c is counted by the flit on tx in cycle
c+2, whether that flit was bypassed or read from the RAM.

A buffered flit wins a cycle before it is loaded. While it sits in the read
stage it has not spent yet, so the figures that the next pick checks
(``ded`` and the shared credit below) are the counters less that flit, taken
by the same rule. Its pool depends only on registers.

A message may start only when credit covers all its flits. We do this with a
reservation ``R``, the count of payload flits of messages already started that
are still to go. A header of ``len`` payload flits on VC v starts when
``len + 1 <= ded[v] + S``, where ``S = prot + gen - R`` for snoop, response and
data and ``S = min(gen, prot + gen - R)`` for request, which cannot reach the
protected pool. The header adds ``len`` to ``R`` and each payload flit takes
one away, both at the pick.

The pick does no arithmetic on the counters, and neither does the path
from the pick to the flags of the next cycle: the early sums are compared with
every threshold the late spend and reservation can ask for, and the late
terms only select among those compares. ``S`` for the other classes is
kept as its own register (``spare``, equal to ``prot + gen - R``) and updated
by the same returns, spends and reservations, and registered flags say
whether ``spare`` and ``gen`` reach each threshold from 1 to 6. The next
``prot``, ``gen`` and ``spare`` counts and flags are made twice, for no shared
spend and for one, from the registers, the returns and the reservation, and
the spend of the flit loaded into tx only selects between the two at the
register inputs. Each VC's pool is decoded from registers, so that spend is
one AND-OR of the one-hot VC per pool. The pick reads
the flag for ``len + 1`` flits, or ``len`` with the dedicated credit held, one
threshold higher while the read stage holds a flit that takes shared credit.
For example, a data header with ``len`` 1 on a VC without its dedicated
credit, behind a read-stage flit that takes a protected credit, needs the
flag for ``spare >= 3``. The generated-message queues read the same flags,
one threshold lower when a free VC of the class holds its dedicated credit.
The read-stage flit moves the thresholds up even in the cycle the link goes
down, so that ``link_up_i`` stays out of the front of the pick. Nothing is
picked while the link is down, so this costs nothing.

The counters themselves always hold exactly the credits the partner has
granted and not yet seen used, so a started message never waits for credit,
and payload flits still spend by the per-flit rule above (a payload flit
takes its VC's dedicated credit if the partner has returned it in the
meantime).

A returned credit that would take a counter above its allotment is dropped
and reported on ``err_o`` as ``ERR_CRD_OVERFLOW`` with this port and a zero
header, one cycle after the return. This covers a second dedicated credit for
a VC, a 33rd protected credit, a general credit beyond the allotment, a
dedicated credit for a VC that the build does not have, and pool value 3.
While the link is down every counter and ``R`` are held at zero, and returns
are ignored without a report.

``egr_credit_o[c]`` is the dedicated credits of the VCs of class c, plus the
protected count unless c is request, plus the general count, saturated to 63
and registered. It does not subtract ``R``.

Arbitration
-----------

A VC can send when one of these holds:

* its queue head continues the message the VC has open on tx;
* it has no message open and credit covers the whole message at its head;
* it carries a generated message that is open on tx (the payload flits are
  zero and need no buffer).

The classes are served by deficit round robin. Each class has a deficit
counter loaded with its weight from ``CLASS_WEIGHT`` (0 counts as 1) at the
start of a round. The class holding the turn sends while it can send and has
deficit left, one flit per cycle, and each flit costs one. The turn then
passes to the next class that can send and has deficit. A new round starts
when no class that can send has deficit left. For example, with weights 4, 1,
3, 4 and the snoop and response classes backlogged, they send 1 and 3 flits
per round. The allocator grants the classes into the egress buffer by the
same weights (Switch allocator, Class order), because it moves at most one
flit a cycle into the buffer and a congested egress therefore holds only a
few flits. Inside the class a round-robin arbiter picks among its VCs and the
class's generated-message slot. Its pointer moves only when the class wins.
While the link is down or a drain step is pending, the arbiter still picks
but its winner is dropped and no pointer or deficit moves. The requests are
not gated, because ``link_up_i`` reaches every egress through a wide fan-out.

While a slice's ``DATA_ERR`` is queued in the generated messages, no data
header of the VC queues starts, neither read nor bypassed, so that the
``DATA_ERR`` goes ahead of the home's late completion of the same read
(Cochineal-SW coherence specification, Timeouts). ``csw_egress_gen`` counts
the data messages in each slice response queue, and the hold register
(``slice_err_hold_q``) is set in the cycle after one is pushed, which is the
first cycle it can be offered. It clears a cycle after the last one has been
taken, because the count takes its pop a cycle late, which keeps the tx pick
off the register's input. The hold enters the pick as one AND with the idle
term of each data VC, which also comes from registers. It is off while the
data class is stalled, because all of its messages are then discarded.

Payload flits of a data message already open go on through the hold, so the
``DATA_ERR`` finds a free VC of its class. It cannot deadlock: data is
always sinkable, so credit that the data class may spend keeps coming back,
and nothing else of the class starts meanwhile. The ``DATA_ERR`` then has
the credit hold and the stall timer of any generated message. The switch
sends a ``DATA_ERR`` of its own only when a read's tracker entry expires
with its home silent, so the hold costs nothing in normal traffic.

Flits of different VCs interleave freely on tx. A VC never interleaves,
because a header is only eligible on a VC with no open message.

Generated messages
------------------

The turnaround queue from the port's own ingress (``turn_msg_i``) and the
response queue of each slice (``rsp_msg_i``) are two entries deep.
``turn_ready_o`` is decoded from its queue count. ``rsp_ready_o`` runs to
the slices across the die, so it comes straight from a register. In each
cycle that register is loaded with the ready that the queue's count will
give in the next cycle, and this cycle's pop only selects between two
compares made before it. The register is therefore equal to the decode of
the count in every cycle (this is asserted). A slice pushes only while it
sees ready, so no response can find the queue full and none is in flight
beyond the count, and a stream from one slice still moves one response per
cycle. A generated message is a header
built from ``hdr`` (bits above 127 zero) followed by ``hdr.len`` zero payload
flits, in class ``cls``.

The snoop-copy queue of each slice (``snp_msg_i``) is a ring of two slots that
the slice mirrors, so it has no ready. The slice writes a copy only into a
slot it knows to be free, and both sides step their write pointer on every
copy. ``snp_cancel_i`` has one bit per slot. A head whose slot is cancelled is
never offered and leaves the ring in that cycle. ``snp_pop_o`` pulses (one
cycle late, registered) for every copy that leaves the ring, taken for tx or
dropped. A cancel therefore stops every copy that the egress has not taken by
the cycle the cancel bit rises.

``cmp_hold_i`` from the port-to-slice network stops new sends as a down link
does, but starts no drain. It is high while the Completes made
from this port's departures wait for their slices.

Per class, a queue head is offered when some VC of the class has no message
open on tx and credit covers ``hdr.len + 1`` flits on it. Among the queues
offering in a class, a round-robin arbiter picks one. It takes the lowest free
VC of the class that holds its dedicated credit, else the lowest free VC. The
header goes through the read stage like a RAM read, so a generated message
never needs the bypass slot. A fabric header queued behind an open generated
message on the same VC waits for its tail.

Link down
---------

When ``link_up_i`` is low, no new flit wins and the counters are zero. For
each VC with a message open on tx:

* a generated message is closed, its remaining zero flits are not sent;
* a fabric message enters drain. Its remaining flits are removed one per
  cycle from the queue, freed and returned as buffer credits. A flit that
  arrives for a draining VC is queued first and removed from there, so the
  fabric input stays out of the drain pick.

Drain has priority over sending. A drain step waits for an empty read stage,
so a discarded tail never reports its departure in the same cycle as a tx
tail. Messages queued in full whose header has not gone are kept and are sent
after the link is up again and the partner has granted credit.

A flit read from the buffer or generated reaches tx one cycle after it wins,
and leaves its queue when it wins. The egress sees the link only through
``link_up_i``, which is registered at the top level, so a flit can win in the
last cycle before ``link_up_i`` falls. It is shown in the next cycle anyway,
with ``link_up_i`` already low, so every flit that wins is shown on tx and no
header leaves its queue unseen. When the partner's level falls in cycle t,
``link_up_i`` is low from t+1, the last bypassed flit is shown in t+1, the
last read-stage flit in t+2, and the rest of a message whose header went out
is drained as described above. The partner ignores the flits of t+1 and
t+2, so a message whose header is among them is lost with the link, as the
interface specification says (Reset and link start). For example, a
single-flit request that waits for credit gets it in cycle t, wins in t and
is shown in t+2, where the partner drops it. The credit it was shown with is
not counted, because the counters are zero from t+1.

Credit stall
------------

The interface specification (Errors, Credit stall) gives what a stalled
class does at the pins. Only the class whose timer fired stalls, and the
other classes of the port keep sending with the credit counters as they are.
Inside the egress we reuse the normal pick for the discards, so no new logic
sits on the fabric input or in front of the VC arbiters.

There is one 16-bit tick counter per class, ``stall_count_q[c]``. It
restarts while the link is down, when a credit comes back on
``tx_crd_valid_i`` that names class c or that class c may spend (a general
credit, or a protected credit unless c is the request class), while
``tx_valid_q`` is high with a class-c flit, while
``waiting_q[c]`` is low (no queued flit of a class-c VC and no class-c
generated message at a queue head, registered), while ``cmp_hold_i`` is high,
and while class c is stalled. On a tick each count is compared with
``CRD_TIMEOUT`` (kept in a local register), and a class that has reached it
fires and sets its bit of ``stall_due_q``.

While ``stall_due_q[c]`` is high no header of class c wins. The room flags
of class c read as zero, so no header and no generated message of the class
fits, and only its VCs with a message open on tx keep their requests. We
clear the flags rather than gate the winner, because a winner gate would let
the deficit round robin pick a header again and again while a payload flit
waits, and the flags sit on the register side of the fit, away from the
head lengths.

Class c stalls (``stall_q[c]``) at the end of the first due cycle in which no
class-c VC has a message open, the read stage holds no class-c flit and
``tx_valid_q`` carries none. Nothing of the class can win in that cycle, so
nothing of it is on its way to tx when the stall starts. The due state is
dropped instead, with no stall, if the timer of class c restarts first.

The credit counters keep counting through a stall, because the protected and
general pools are shared with the classes that still send. They stay exact,
since a stalled class has nothing open and spends nothing. ``csw_egress_credit``
only clears the published figure of a stalled class. The room flags of a
stalled class read as all ones, so that every head and every generated
message of the class fits.

A stalled class may win only in a cycle in which ``stall_slot_i`` is high.
The top gives one slot every 8 cycles to the ports with a stalled class in
turn. A slot is *used* (``slot_use``) when some stalled class has its stall
event logged and has work, that is a queued flit or a generated message
waiting (``waiting_q``) or a generated message open on tx. In a used slot
only the stalled classes take part in the class pick, and in every other
cycle only the classes that are not stalled. So a discard and a normal send
never meet in one pick, every pick of a used slot is a discard, and the
decision is made from registers before the requests are formed. The class
masks enter the deficit round robin after the VC arbiters, next to the
class requests. A used slot in which the stalled classes cannot win after
all (a cancelled snoop head, for example) picks nothing, which costs the
other classes one cycle.

A discarded flit is loaded as usual, but it is marked void in the read stage
(``sb_void_q``), ``tx_valid_q`` stays low and nothing is spent, reserved or
released. The departure, the buffer credit and the read of the RAM happen as
for a sent flit, so ordering counts drain and the allocator keeps granting
to the port. A fabric header that is loaded void is reported on ``err_o`` as
``ERR_CRD_STALL`` with its header and class. For a request or a snoop the
error response is built here and registered on ``stall_rsp_o`` with the port
the message came from.

The stall of a class is reported with a zero header and its class. Its
report waits in ``start_pend_q[c]`` until ``err_o`` is free, and the class
uses no slot before it has been reported, so its own discards follow its
event. Because the counters run during a stall, a credit overflow can now
meet a discard report. The overflow is reported at once and the discard
report waits in a one-entry hold (``report_hold_q``), which also keeps slots
from being used until it has gone out. The priority is overflow, held
discard, new discard, stall event, and ``err_o`` stays a single register.

The top registers the ``stall_rsp_o`` of every egress in a copy of its own,
ORs the copies (at most one is valid in a cycle, asserted), registers the
result and sends it to every egress on ``stall_rsp_i``. The egress of the
named port puts it in a two-entry queue of ``csw_egress_gen``, beside the
turnaround queue, and sends it as any generated message. ``stall_room_o`` is
a register that is set while that queue holds at most one entry after this
cycle's push. It does not look at this cycle's pop, so room comes back a
cycle after a pop, and the pick stays off the path to the top. The top
registers the room flag of every port again and gives a slot only while
every copy shows room. The response of a slot is in those copies within
seven cycles of the slot, before the next slot is handed out, so the queue
never overflows. In the latest case, a slot that the top hands out in cycle
t is on ``stall_slot_i`` in t+1, the discarded header is loaded from the
read stage in t+2, and its response is on ``stall_rsp_o`` in t+3, in the
top's copy in t+4 and on ``stall_rsp_i`` in t+5, where it is pushed. The
room flag shows it in t+6 and the top's copy in t+7, and the next slot is
handed out in t+8. A queue head whose class is stalled at this port is
flushed, because it would only be discarded, and a stalled response class
cannot then hold back the slots of every port.

The stall of every class ends when ``link_up_i`` falls. The counters are
then zero, as for any link drop, and the egress waits for the allotment once
the link is up again. ``stalled_o`` is a register that is set while any
class is stalled, and feeds the slot turn and ``CRD_STALLED``. The top
registers it again before the slot turn, so a port joins the turn a cycle
after its first stalled cycle. Only the first slot of a stall can be later
for this, by one slot period when the port stalls in the cycle in which a
slot is handed out, and the path from a slot to the room flags (the seven
cycles above) is unchanged. A slot that reaches a port whose stall has just
ended is left unused.

Every output of the stall logic to the rest of the switch (``stalled_o``,
``stall_rsp_o``, ``stall_room_o`` and ``err_o``) comes straight from a
register.

Credit hold
-----------

Credit is checked for the whole message at its header, so a header can be
passed over by smaller messages. Take a partner that returns credit slowly
and a stream of single-flit responses: each protected credit that comes back
is spent by the next response, and a data message that needs ``len + 1``
credits at once never sees them gather. Every shared credit restarts the
data timer, so nothing stalls, and without more the message would wait for
as long as the stream lasts. The same happens to a request, which needs one
general credit, when the other classes spend each general credit once the
protected pool is empty. The hold bounds that wait.

A header *waits* while it is at the head of its VC queue with no message open
on the VC, or at the head of a generated-message queue. It is *short* while
it waits and does not fit. Each VC and each class's generated-message slot
has a counter, ``hold_count_q``, that steps on every returned credit that
its class may spend (a general credit, a protected credit unless the class
is request, a dedicated credit of a VC of the class) in a cycle in which its
header is short (``slot_short_q``, registered). It clears when the slot has
no waiting header, so it restarts with every header that starts, and stops
at ``HOLD_CREDITS`` (8). A slot at 8 whose header is still short arms its
class. While no class is held, a round-robin pick among the armed classes
that are not stalled or due to stall loads ``hold_q``, and at most one class
is held at a time.

The hold acts on the room flags, as the stall does. Each class has a
one-hot room mode in registers (``mode_plain_q``, ``mode_ones_q`` for a
stalled class, none for a class whose stall is due, ``mode_keep_q``,
``mode_ded_q`` and ``mode_data_q``), loaded from the next cycle's stall, due
and hold state, so the flags of the pick pass one AND-OR:

.. list-table::
   :header-rows: 1

   * - Held class
     - Room flags of the held class
     - Room flags of every other class
   * - request
     - unchanged
     - one shared credit kept back while a general credit is held
       (``room_keep``): bit j needs j + 1 credits for j > 0, and bit 5
       reads zero while the read stage holds a flit that takes shared
       credit, since there is no flag for seven
   * - snoop or response
     - unchanged
     - bit 0 only, so a header starts only with ``len`` 0 on a dedicated
       credit
   * - data
     - every bit also needs the bit of the longest data message waiting
       (``data_need_q``, a one-hot of ``len + 1``, or of 5 while a
       generated data message waits)
     - bit 0 only

For example, with data held, a snoop on a VC that holds its dedicated credit
still goes, but a response that would spend a protected credit waits. The
shared credit that comes back then gathers, because the ``spare`` count
(``prot + gen - R``) only falls when a header reserves or a flit spends
shared credit, and payload flits of open messages release as much as they
spend. Tying the data flags to the longest data message waiting makes every
waiting data head of the class fit in the same cycle, so the VC round robin
serves them in turn, and a data VC whose messages are short cannot pass a
longer one for ever. Only the generated-message head that the queues offer
is seen here, so a waiting generated data message counts as five flits.

The request hold keeps the protected pool open to the other classes, because
the request cannot use it. They spend protected credit first, so while the
switch holds no general credit a message that fits is covered by protected
credit alone. Once a general credit is held they leave one shared credit
uncommitted, and the general credit stays for the request. Protected credit
keeps moving to a home whose requests are blocked, as the blocked-home rule
asks.

An earlier form in which a held data class waited for room for five flits,
whatever the data messages were, left the coherent build at 32.9 flits per
40 cycles in ``protected_pool_stall`` (seed 41), under the 33 of that rule,
with 118 idle cycles in which the switch held protected credit for a whole
message. Tied to the longest data message waiting, the same run gives 34.0
and 29 such cycles, against 34.1 and 11 before the hold.

The hold ends (``hold_d`` cleared) when the tx register shows a header of
the held class (``tx_header_q``), when the class has nothing waiting
(``waiting_q``), when its stall is due or has started, and while the link is
down. So a class whose partner stops returning the credit it can use holds
the others only until its own timer fires. A header that was picked just
before the hold began can end it early. A slot of the held class that is
still at 8 then arms the class again at once, behind any other armed class.

``hold_q`` is a register and selects among registered flags, so the bypass
flag of an arriving flit already includes it. The counters, the pick among
armed classes and the end of the hold work from registers and the returned
credit on the link pins, and nothing of the hold follows the pick.

In the throughput tests the sinks are always ready, so the hold should not
engage and the class weights are kept. A run of ``perf_throughput`` (seed
32, coherent and MIN8) with a simulation-only count of hold engagements
added to a copy of the egress counted none. It was made on the form before
the data hold was tied to the longest data message, which differs only
while a hold is engaged.

The bound, worked from these rules, is in the interface specification
(Egress arbitration, Credit hold). The unit case ``egr8_hold`` runs it:
eight protected credits come back 40 cycles after their flits, snoops and
responses arrive without a break, and a data message of ``LINE`` payload
flits must go within the bound. Without the hold the same case sends the
data message only after the stream ends, 2,455 cycles after it arrived.

Departures
----------

``depart_o`` is registered and pulses once per message with the message's
header, ``src_port`` and ``egr_port`` = ``PORT_ID``:

* in the cycle its tail is on tx;
* one cycle after a drained message's tail is discarded, so that ordering
  counts drain after a link down.

``src_port`` is the fabric ``src_port`` of the header, or ``PORT_ID`` for a
generated message. The header of an open data message is held per data VC
from its header flit to its tail. A generated message closed by a link down
reports no departure.

Timing
------

Within one cycle the requests are formed from registers, the deficit round
robin picks, and the pick then only steers muxes: the queue pointers, the
RAM read address, the read stage and the tx register. The arriving fabric
flit selects a bypass flag and joins the pick only at those muxes. After the pick only counters step by one or by ``len``, and the
``spare`` flags of the next cycle are selected from compares made before it.

The table below gives the worst paths of ``make synth`` of the coherent
build at the slow corner with ideal wires and no repair, from a run made
before the queue heads and seconds moved into flops. The layout estimate of
that run met 2.5 ns across the block with 40 ps to spare. After the change,
``make synth SYNTH_TOP=csw_egress`` (the unit alone, every input 500 ps
late by ``syn/csw.sdc``) misses 2.5 ns by 100 ps on eight endpoints, the
``spare`` counter and flags, from the fabric input, and its layout estimate
meets 2.5 ns by 11 ps. The full build was not run again.

With the credit stall, ``make synth SYNTH_TOP=csw_egress`` gives 31,814
cells, +12 ps by the layout estimate and -70 ps with estimated wires (worst
path from a dedicated credit through the tx pick into the departure header
register). The RTL before the stall, synthesized the same way on the same
day, gave 29,524 cells, +1 ps and -204 ps (gen-queue read pointer through the
tx pick into the ``spare`` counter). None of the failing endpoints belongs to
the stall logic, whose timer compare is registered and which enters the pick
only as registered terms of the winner gate.

With a credit-stall timer per class, ``make synth SYNTH_TOP=csw_egress``
gives 31,937 cells, +27 ps by the layout estimate and -206 ps with estimated
wires, on 423 endpoints (worst path from a generated-message queue's read
pointer through the tx pick into the departure header register). The RTL
before the change, synthesized the same way on the same day, gave 31,814
cells, +12 ps and -70 ps (from a dedicated credit through the tx pick into
the same register). An earlier form of the change, which gated the pick's
requests instead of the room flags while a stall is due, gave 32,108 cells,
+4 ps and -144 ps, and a trial of the final form with the per-class pending
flags of ``csw_egress_gen`` folded into one gave 31,841 cells, +6 ps and
-325 ps. The estimated-wire figure therefore moves by more than 100 ps with
changes off the worst path, and these runs do not show how much of the
difference to the RTL before comes from the stall's own logic. No failing endpoint belongs to the stall timers or the
error report. The stall enters the pick only through registered terms: the
winner gate and, while a stall is due, cleared room flags.

With the stall per class, ``make synth SYNTH_TOP=csw_egress`` gives 32,766
cells, +32 ps by the layout estimate and -14 ps with estimated wires, on five
endpoints (worst path from a snoop-copy ring's read pointer through the tx
pick into the ``spare`` flags). A first form of the change, which kept the
VC of a discard in the read stage and masked the spend with the void flag,
gave 33,044 cells, +5 ps and -160 ps, with the void flag at the start of the
worst path. The class masks of the pick come from registers only, and no
failing endpoint belongs to the stall logic.

With the fabric flit out of the arbitration, the registered ready to the
slices and the timer restart by shared credits, ``make synth
SYNTH_TOP=csw_egress`` gives 33,426 cells, +23 ps by the layout estimate
and -22 ps with estimated wires, on six endpoints (worst path from a
snoop-copy ring's read pointer through the tx pick into the ``spare``
counter and flags). The RTL before these changes, synthesized the same way
on the same day, gave 32,766 cells, +32 ps and -14 ps on five endpoints of
the same kind. No failing endpoint starts at the fabric input. A first
form of the bypass, in which the bypass select also steered the wide
per-VC muxes of the picked VC's fields, gave 33,188 cells, +31 ps and
-82 ps on 385 endpoints, most of them the departure header and the held
data headers.

With the credit hold, ``make synth SYNTH_TOP=csw_egress`` gives 33,788
cells, +17 ps by the layout estimate and -53 ps with estimated wires, on
400 endpoints, nearly all of them the departure header (worst path from a
snoop-copy ring's read pointer through the tx pick into ``depart_q``). The
RTL before the hold, synthesized the same way on the same day, gave 33,426
cells, +23 ps and -22 ps on six endpoints. A first form with the hold's
cases in a priority mux after the stall's, and a seventh ``spare`` flag for
the keep-back room, gave 33,918 cells, +13 ps and -133 ps on 163 endpoints
(worst path into the ``spare`` flags), which led to the registered room
mode and to six flags.

With the next credit counts made for both spends and selected by the spend,
``make synth SYNTH_TOP=csw_egress`` gives 33,956 cells, +23 ps by the layout
estimate and -94 ps with estimated wires, on endpoints of the ``spare``
counter and flags and the departure header only (worst path from a
generated-message queue's read pointer through the tx pick into the
``spare`` flags). The RTL before, synthesized the same way on the same day,
gave 33,788 cells, +17 ps and -53 ps. A first form that subtracted the
reservation after the pick with an adder gave +9 ps and -169 ps, and one
that selected the reservation through a three-bit sum gave +27 ps and
-131 ps (worst path into the read-stage header). The whole coherent build
(``make synth SYNTH_TOP=csw_coherent``) misses 2.5 ns by 47 ps by the layout
estimate, with its latest path in an ingress. The RTL before was not
synthesized whole on the same day. Its last whole run missed by 88 ps, on
the path from ``prot`` to ``spare``.

.. list-table::
   :header-rows: 1

   * - Module
     - Worst path
     - Slack
     - Cells on it
   * - ``csw_egress_buf``
     - read-stage valid, tx pick, pop, queue head pointer
     - -420 ps
     - 41
   * - ``csw_egress_credit``
     - read-stage valid, tx pick, reservation, ``spare`` flags
     - -412 ps
     - 42
   * - ``csw_egress_arb``
     - read-stage valid, tx pick, deficit counter
     - +296 ps
     - 32
   * - ``csw_egress_gen``
     - read-stage valid, tx pick, queue count
     - +322 ps
     - 40

With the hold for a slice's ``DATA_ERR``, ``make synth SYNTH_TOP=csw_egress``
gives 33,794 cells, +17 ps by the layout estimate and -190 ps with
estimated wires (worst path from a dedicated credit through the tx pick
into the drain flags). The RTL before, synthesized the same way on the same
day, gave 33,564 cells, +21 ps and -45 ps (from a dedicated credit into the
open flags of the generated messages). A first form that ANDed the
registered flag with the stall flag in front of the pick gave 33,804 cells,
+8 ps and -159 ps (from the read-stage valid into the ``spare`` counter).
The hold adds one AND from a register to the pick, so these runs show how
far the estimated-wire figure moves with a small change. The whole builds
were not synthesized.

Checks in the RTL
-----------------

The modules assert, among others: no write to a full buffer, queue counts
matching the slots in use, fabric flits header first and contiguous per VC
with ``last`` on flit ``len + 1``, tx flits of a VC forming whole messages,
no credit spent that is not held, the reservation covered by the shared
counters, one buffer credit and one departure per cycle at most, the RAM
header length matching the one used for the credit check, every flit loaded
into the tx register being shown while the link is up, no header of a
class winning while its stall is due, no data header of the VC queues
starting while a slice's ``DATA_ERR`` is queued and the data class is not
stalled, the count of those ``DATA_ERR`` messages covering every data head
of a slice response queue, a class stalling with nothing of it
open or on its way to tx, no flit of a stalled class on tx, at most one
held class and none that is stalled, one room mode per class matching its
stall state, no header of another class that takes
shared credit while snoop, response or data is held, at most one error
report per cycle, a bypass only in a cycle in which the
arbiter has no request and with the arriving flit's fields matching its
VC, the registered ready to each slice matching its queue count, and the
valid/ready handshakes of the generated-message sources.

Known limits
------------

* The bound of the credit hold assumes the partner keeps returning credit
  that the waiting class may spend. When the partner stops returning credit
  that the held class can use, the hold lasts until that class's stall is
  due, which at the reset value of ``CRD_TIMEOUT`` is 4,096 ticks. The
  shared credit that the switch already holds, less than the held header
  needs, then stays unused by the other classes (all of it while snoop,
  response or data is held, one credit while request is held), and a
  header of another class that needs it waits as long.
* A slice's ``DATA_ERR`` can sit behind a response-class message in the
  egress's response queue of that slice. The data headers of the VC queues then also wait
  for that message's response credit, or until the response class stalls
  and discards it.
