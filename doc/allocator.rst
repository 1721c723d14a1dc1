Switch allocator and flat crossbar
==================================

The allocator (``csw_alloc``) decides, once per cycle, which virtual output
queue head of which input crosses the fabric to which output. It is a
separable, input-first allocator that makes one pass per cycle: a request
stage at the inputs and a grant stage at the outputs, both combinational, so
a head offered in cycle t is granted in cycle t. Each input requests one
output, and each output grants one of the inputs that requested it. Because
an input never holds two grants, every grant is used, and there is no accept
stage and no second iteration. An output that no input picked in a cycle
stays idle in that cycle even when some input holds a head for it. The same
module serves the flat crossbar (``NUM_IN = NUM_OUT = NUM_PORTS``) and each
8x8 element of the multistage fabric. Its request and grant stages are a
module of their own, ``csw_alloc_match``, which the first stage of the
multistage fabric uses as well. In the flat fabric the grant leaves the
allocator from registers, in the cycle after the one that decided it
(``GNT_REG``, see The grant and The border).

The matching efficiency of one pass is not a design figure. The saturation
throughput that the requirements set is measured at the top level by
``make dv-perf``.

A granted message of ``len + 1`` flits is then streamed by its input, one
flit per cycle, through the crossbar (``csw_xbar``) into the egress buffer of
its output. The allocator keeps the egress-buffer credits of every output, so
a grant always finds room, and the egress never pushes back.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``req_i[i][c][o]``
     - in
     - ``alloc_req_t``
     - head of the queue of input i, class c, output o (``valid``, ``aged``,
       ``ordered``, ``vc``, ``len``), and its second message (``next_valid``,
       ``next_ordered``, ``next_vc``, ``next_len``, used with ``GNT_REG``
       only); from registers in the ingress
   * - ``gnt_o[i]``
     - out
     - ``alloc_gnt_t``
     - grant to input i (``valid``, ``port``, ``cls``, output ``vc``,
       ``fast``), in the cycle of the request, or with ``GNT_REG`` from
       registers in the next cycle
   * - ``gnt_voq_o[i][c][o]``
     - out
     - bit
     - set when the grant to input i names class c and output o, beside
       ``gnt_o[i]`` and from registers of its own with ``GNT_REG``, so the
       ingress needs no decode of the grant (see The border)
   * - ``buf_crd_i[o]``
     - in
     - ``buf_crd_t``
     - one egress-buffer flit of output o freed (``valid``, ``cls``, ``vc``)
   * - ``class_weight_i``
     - in
     - ``class_weight_t``
     - the four class weights of ``CLASS_WEIGHT``, in flits per round, for
       the class order of every output (see Class order)

Parameters are ``NUM_IN`` and ``NUM_OUT`` (2 to 32), ``VCS_PER_CLASS`` (1 to
4) and ``GNT_REG``, which the flat fabric sets and whose default (clear)
keeps the same-cycle grant for the fabric elements. A global VC index is
``cls * VCS_PER_CLASS + vc``, and the class numbers are REQ 0, SNP 1, RSP 2
and DAT 3.

Allocation in one cycle
-----------------------

Eligibility
~~~~~~~~~~~

A head (i, c, o) is eligible in cycle t when all of these hold:

* ``req_i[i][c][o].valid`` is set. With ``GNT_REG``, for the queue granted
  to input i in cycle t-1 the queue's second message takes the place of its
  head, so there ``next_valid`` must be set (see The grant);
* input i is not busy and output o is not busy (see Busy windows);
* the pair is not held by another pair's reservation (see Reservations);
* its output VC has room at output o. For an ordered head (``ordered`` set)
  this is VC ``vc`` of class c, and ``vc`` must be below ``VCS_PER_CLASS``.
  For any other head it is any VC of class c.

The busy, hold and room flags are registers, and so is the grant that
selects a second message in place of a head, so eligibility is a few gates
deep once the heads are known. The heads, ``aged`` included, come from
registers in the ingress.

Pair class and level
~~~~~~~~~~~~~~~~~~~~

An (input, output) pair can hold eligible heads of several classes. The pair
offers exactly one of them, its *pair class*. When it holds eligible heads
with ``aged`` set, they take turns. Every pair keeps the class of its last
grant of an aged head, and offers the first aged class after that one in the
order REQ, SNP, RSP, DAT, wrapping round from DAT to REQ. The register resets
to REQ, so a pair that has never been granted an aged head starts with SNP.
Otherwise the pair class is the class of its eligible heads that comes first
in the output's class order (see Class order below). We take the output's
order here, not a fixed one, because an input of a fabric element carries
the queues of many rx ports, and a fixed order at the pair would settle the
classes' shares of the output before the output's own order could.

For example, a pair with aged SNP, RSP and DAT heads whose last aged grant
was RSP offers DAT. If DAT is granted and all three are aged again, it
offers SNP next, then RSP. The turns matter in the fabric elements, where an
input carries the queues of many rx ports. There the data and response
queues of other ports can be aged on a pair in every cycle, and with the
highest class first an aged snoop or request on the same pair would wait
for as long as they lasted.

The pair's *level* ranks it at the output. Level 0 holds the pairs with an
eligible aged head of any class. Every other pair with an eligible head is at
the level of its pair class, one level per class. A pair with no eligible head
has no level and takes no part.

Request stage
~~~~~~~~~~~~~

Every input i has two round-robin pointers over the outputs: one for aged
pairs and one for all pairs. If input i has a pair at level 0, it requests
the first output at or after its aged pointer whose pair is at level 0.
Otherwise it requests the first output at or after its second pointer whose
pair has any level. An input requests at most one output per cycle.

Only the pointer that made the request moves. The pointer for all pairs
moves only in a cycle in which its request is granted, to one past the
requested output. The aged pointer moves in every cycle in which it makes a
request: to one past the requested output when the request is granted, and
onto the requested output when it is refused. An input therefore keeps
requesting a refused aged pair for as long as that pair stays at level 0,
even when another of its pairs turns aged in the meantime.

The aged pointer holds on a refused output because the earlier rule, which
left it behind the refused output, has no bound. Take inputs 1 and 2 with
aged pairs at outputs 0 and 2, and input 0 with an aged pair at output 0 and
another at output 2 that is aged only in every other cycle. Input 0 then
requested output 2 in exactly the cycles in which output 0's pointer had
come round to input 0, and its pair at output 0 waited without end. The
ingress can cause this, because a pair leaves level 0 when its output turns
busy or loses room.

Grant stage
~~~~~~~~~~~

Every output o has one round-robin pointer over the inputs per level. It
looks only at the inputs that requested it in this cycle, each at the level
of its pair. Level 0 wins if it has a requester, and otherwise the class that
comes first in the output's class order among the levels that have one. Within
the winning level the output grants the first requesting input at or after
that level's pointer. That pointer moves to one past the granted input.
Pointers of the other levels do not move. Every grant is taken, because its
input made no other request.

So the age override and the class order apply among the heads that meet at
an output in one cycle: an aged head beats every class, and the other classes
go in the output's weighted order. Aged heads of one pair take turns by
class, as above. An input with heads for several outputs offers only one of
them per cycle, chosen by its own pointer without regard to class. We chose
this because letting every input offer every head makes several outputs
grant the same input, of which all but one go unused.

Every pointer resets to index 0, and "first at or after the pointer" wraps
from the highest index to 0.

Reservations
~~~~~~~~~~~~

An aged pair can be kept from ever being eligible when its input and its
output are busy in turn. Take input 0 with an aged data head for output 0
and a stream of 5-flit data messages for output 1, while inputs 1 and 2 keep
output 0 busy with 5-flit messages. If input 0's grants fall one cycle after
output 0's, input 0 is busy in every cycle in which output 0 is free and the
other way round. Each side is granted again in its next free cycle, so the
two stay out of step and the aged head would wait until input 0's stream
ends. Reservations bring the input and the output free in the same cycle.

Every input holds at most one reservation. A pair is *waiting* when it holds
an aged head that has room at its output, or holds an aged head while its
output is busy, because the room flags are not known then (see Egress-buffer
credits). In every cycle in which an input holds no reservation and has
waiting pairs, it picks the first waiting pair at or after its reservation
pointer and moves that pointer to one past the picked output. Unless the
picked pair is granted in that cycle, the input reserves it. From the next
cycle on:

* the input takes no message of another pair, so it only finishes the
  message it is streaming;
* the output takes messages only from inputs that hold a reservation on it.
  Several inputs can hold one on the same output.

The pair is then at the aged level in every cycle in which its input and
output are both free, and it is the only pair its input can request. The
output grants its reserving inputs in the order of its aged-level pointer.
A reservation ends when its pair is granted, when the pair holds no aged
head any more, or in a cycle in which input and output are both free and
none of the pair's aged heads has room, so an output is never held for a
head that cannot go.

In the example, input 0 is granted a 5-flit message for output 1 in cycle
10 and is busy in cycles 11 to 14. Input 1 is granted output 0 in cycle 11,
which is busy in cycles 12 to 15. In cycle 11 input 0 is busy and its aged
pair (0, 0) is waiting, so input 0 reserves it. From cycle 12 input 0 takes
nothing for output 1, and output 0 takes nothing from inputs 1 and 2 unless
they hold a reservation on it. Input 0 is free from cycle 15 and output 0
from cycle 16, where pair (0, 0) is granted. These are the cycles in which
the allocator decides. With ``GNT_REG`` every message crosses one or two
cycles after its grant (The grant), which moves nothing here. In the cycle
after a grant its queue offers its second message, which is not aged, so a
pair whose aged head was just granted neither waits nor keeps a reservation
for it.

A reserving input stays idle while its output finishes other messages, and
the output turns away heads of other inputs while a reserving input
finishes its own. Only aged heads reserve, and with the reset ``AGE_LIMIT``
a head must wait 256 cycles to turn aged, so the cost is paid where a head
would otherwise wait longer still.

Reservations are registers. The grant sees them only through one hold flag
per pair, ``held[i][o]``, which is set when input i or output o holds a
reservation that is not (i, o). A rule that made an input wait for the busy
output of its aged pointer gave a similar bound, but it put the busy flags
and the aged heads into the request stage and added about 150 ps to the
path from a room flag to ``gnt_o``. The reservations sit in a module of
their own, ``csw_alloc_reserve``, which takes the aged-head and room flags
of every pair, the busy flags and the grant, and gives the hold flags. The
first stage of the multistage fabric uses the same module for its (input,
path) pairs (``fabric.rst``, Reservations in stage one).

Waiting bounds
~~~~~~~~~~~~~~

A pair that is at level 0 in every cycle is granted within ``NUM_IN *
NUM_OUT`` cycles, whatever the other pairs do, so it is refused in at most
``NUM_IN * NUM_OUT - 1`` consecutive cycles (255 in the coherent build, 63 in
an element of the multistage fabric). The reason is that the input's aged
pointer never passes that pair's output, and it stays on each output that it
requests until that output grants it or the pair there leaves level 0. While
it stays, the input requests at level 0 in every cycle, so the output's level
0 pointer reaches it within ``NUM_IN`` grants. The pointer visits at most
``NUM_OUT`` outputs up to and including that pair's own. The bound is tight at
3 and 4 ports. A pair that leaves level 0, for example because its output is
busy with another input's message, starts the count again.

Reservations bound the wait of a pair that is not eligible in every cycle.
A pair that holds an aged head, and has room for it in every cycle in which
its output is free, is granted within ``NUM_OUT * MAX_MSG_FLITS * (NUM_IN +
1)`` cycles, however its input and output are kept busy (1,360 in the
coherent build, 360 at 8 ports, 60 at 3). A pair whose aged heads lack room
in a cycle in which its output is free, or that holds no aged head for a
cycle, starts the count again.

The count goes as follows. The input makes one step of its reservation
pointer in every cycle in which it holds no reservation, because the pair is
waiting in every cycle. The pointer never passes the pair's output, so the
pair is picked after at most ``NUM_OUT - 1`` steps for other outputs. A step
either grants the picked pair at once or reserves it. Take a reservation
made in cycle s. The input finishes its message by cycle s + 4
(``MAX_PAYLOAD_FLITS``). Until then the output can still be granted to other
reserving inputs, possibly at a lower level if their aged heads lack room,
which leaves the output's aged-level pointer where it was, so the output is
free again by cycle s + 9. From then on the input requests the output at
the aged level in every cycle in which the output is free, and the aged-level
pointer reaches it after at most ``NUM_IN - 1`` grants to other inputs of at
most ``MAX_MSG_FLITS`` cycles each. The reservation therefore ends by cycle
``s + MAX_MSG_FLITS * NUM_IN + MAX_PAYLOAD_FLITS``, and a step takes at most
``MAX_MSG_FLITS * (NUM_IN + 1)`` cycles.

These bounds hold for the pair. A pair that keeps an aged head of class c
with room in every cycle in which its output is free is granted within the
bound again after each grant, and because its aged classes take turns,
class c is granted at the latest on the pair's fourth grant. Such a head is
therefore granted within ``4 * NUM_OUT * MAX_MSG_FLITS * (NUM_IN + 1)``
cycles (5,440 in the coherent build, 1,440 in a fabric element), where the
head of a fabric element is the one the element offers for its class
(``fabric.rst``, Aged heads in the elements).

The unit tests ``alloc8_busy``, ``alloc16_busy`` and ``alloc32_busy`` run
the example of Reservations with every head aged and check the target pair
against this bound, and ``alloc8r_busy`` and ``alloc16r_busy`` do the same
with ``GNT_REG``. The builds ``alloc8r`` and ``alloc16r`` run every test of
the allocator's testbench with the registered grant, where the queues pop a
head only when its grant arrives and offer their second messages beside
their heads. ``make formal`` proves it for every pair of a 2x2
allocator (``csw_alloc.reserve2``), and ``make formal-full`` also for a 3x3
one (``csw_alloc_reserve.reserve3``), both with one VC per class, free heads
and lengths and the room flags cut free. ``csw_alloc.reserve2r`` proves the
bound for the 2x2 allocator with ``GNT_REG`` too, and ``csw_alloc.alloc3r``
proves the 3x3 allocator with it: the grant port gives the grant of the
cycle before, a queue granted in two cycles running has offered a second
message, and no grant meets an earlier message on its input or output in
the cycles it may stream in, fast or not.

A pair that holds eligible heads of several classes and no aged one offers
them in the output's class order, so no class of the pair waits longer than
the rest of a round of the output's deficit round robin. When no other pair
uses that input or output, a head is granted once the classes ahead of it
in the order have spent their deficit, which is at most the sum of their
weights plus ``MAX_MSG_FLITS`` - 1 flits each.

The grant
~~~~~~~~~

Input i receives ``gnt_o[i].valid`` when its requested output granted it.
The grant carries:

* ``port``: the requested output;
* ``cls``: the pair class;
* ``vc``: the head's ``vc`` if it is ordered, otherwise the lowest VC of the
  class that has room at the output;
* ``fast``: with ``GNT_REG``, whether the head flit may leave in the cycle
  the grant arrives (below); clear without it.

Port, class and VC depend only on the request stage, so they settle before
the grant stage finishes.

Without ``GNT_REG`` (the fabric elements) ``gnt_o`` is the grant of the
cycle: the input pops the head in that cycle and streams the message from the
next cycle on.

With ``GNT_REG`` (the flat fabric) ``gnt_o`` comes from registers. A grant
decided in cycle g reaches the ingress in cycle g+1, and the ingress pops the
head and reads the first flit of the message only then. So the head is still
offered in cycle g+1. Every queue also offers its second message from
registers (``next_*``), and for the queue named by its registered grant
(input, class and output) the allocator takes that second in place of the
head in cycle g+1, before the pair class, the room candidates and the aged
heads of the reservations are formed. That queue is kept in a one-hot
register per input, class and output, written with the grant, so the
choice is a mux select from a flop. The room and eligibility of the head
and of the second are formed side by side, and the flop picks one of the
two results. The second has not waited at the head
yet, so it is taken as not aged. A head is therefore never granted twice,
and a queue of single-flit messages is granted in every cycle, as before
the grant was registered. The ingress queue writes its new second in the
cycle of the pop (Ingress unit, Buffer), so the offer of cycle g+2 names the
message behind the new head again.

A message granted in cycle g then crosses in cycles g+2 to g+2+len, one flit
per cycle, or one cycle earlier when the grant is fast. The ingress reads
ahead the first flit of one queue head, one that has just become the head of
its queue, while its read port has nothing else to do, and keeps it in the
RAM's read register. When a grant names that head and has ``fast`` set, the
head flit leaves in cycle g+1, the cycle the grant arrives, and the rest
follow in cycles g+2 to g+1+len. The allocator sets ``fast`` when neither
the input nor the output was granted or busy in cycle g-1 (two registers,
one per input and one per output), and leaves the choice to the ingress.
That is what makes both timings safe: a message granted in cycle h with
``len`` payload flits is done by cycle h+2+len, and if its input and output
were free and not granted in cycle g-1, then h+len < g-1, so it has no flit
left in cycle g+1. A grant in cycle g that is not fast still finds the last
message gone by cycle g+1, because input and output are free in cycle g. At
zero load the head is read ahead by the time it is granted, so the grant
register costs no cycle. Under load most grants are not fast, and a stream
of messages of one input or one output is then still gapless, one cycle
later.

The border
~~~~~~~~~~

Between the allocator and an ingress the grant crosses from a register:
``gnt_o`` leaves flops in the flat fabric, and the ingress meets it with no
more than the select of the granted queue's head slot and the choice between
the read-ahead flit and a read. The granted queue comes one-hot on
``gnt_voq_o``, from a copy of the substitution register that drives only
the ingresses, so the pop of each queue is a flop and the selects of the
granted head and second are AND-OR trees. The binary ``port`` and ``cls``
serve the compares with single registers (the read-ahead head, the
fix-up of a timed-out head) and the flit's metadata. One use is longer
than a decode: the popped queue looks up its new second at once, from the
link of its second register through the message-next pointers and the
message facts of the buffer, which are two lookups behind the grant
(Ingress unit, Buffer). Moving that lookup off the grant needs a third
message per queue in registers, or a second message that a pop leaves
stale for a cycle, which would take back the grant in every cycle of a
queue. Nothing of the ingress
(queue pops, buffer read address, read registers, tracker counts) waits for
the allocator's grant stage in the same cycle, and nothing of the allocator
waits for the ingress's decode of its grant. What each side sees:

* the allocator sees each head it granted once more in the next cycle, and
  takes the queue's second message in its place;
* the ingress sees a grant of a head that it offered in the cycle before. A
  head that timed out in between is taken by the grant, and a timeout of the
  same queue in that cycle is dropped;
* the crossbar and the egress see a message's flits from one or two cycles
  after its grant, its busy window moved by that much.

The first stage of the multistage fabric gives its grant from registers in
the same way, with the same ``fast`` rule, and its ingresses set
``GNT_REG`` too (``fabric.rst``, Stage one and the path choice). It also
takes the pin of a second message from the ingress, because its paths keep
the order of a domain.

Busy windows
~~~~~~~~~~~~

A grant of a message of ``len`` payload flits in cycle g makes its input and
its output busy in cycles g+1 to g+len. A busy input or output has no
eligible head, so neither is granted again before cycle g+len+1, which is the
cycle after the tail is read. A single-flit message leaves both free in the
next cycle. For example, a data message with ``len`` 1 granted in cycle 10
blocks its input and output in cycle 11 only, and both can be granted again
in cycle 12. With ``GNT_REG`` its input learns of the grant in cycle 11, and
its two flits leave in cycles 11 and 12 if the grant is fast and the head
was read ahead, otherwise in cycles 12 and 13. A message granted in cycle 12
to that input or output is not fast, because both were busy in cycle 11, so
it leaves from cycle 14: right behind the first message if that one was not
fast, and after a one-cycle gap if it was.

Egress-buffer credits
---------------------

Every output has a 64-flit egress buffer (``EBUF_DEPTH``), which the
allocator splits into a reserve per VC and a shared pool. The table gives
the split for the egress buffer. An allocator of the multistage fabric whose
outputs feed an element buffer (``BUF_DEPTH``) has the same reserves, a
smaller shared pool, and keeps 10 shared flits from requests rather than 16
(``BUF_REQ_KEEP``, see ``fabric.rst``).

.. list-table::
   :header-rows: 1

   * - ``VCS_PER_CLASS``
     - Reserve per REQ, SNP or RSP VC
     - Reserve per DAT VC
     - Shared pool
   * - 1
     - 1
     - 5
     - 56
   * - 2
     - 1
     - 5
     - 48
   * - 3
     - 1
     - 5
     - 40
   * - 4
     - 1
     - 5
     - 32

The data reserve is ``MAX_MSG_FLITS`` (5), the longest message. Per output,
the allocator keeps a reserve counter per VC, a shared counter, and per VC
the number of flits charged to the shared pool. A grant of L flits on VC v
takes from v's reserve first and the rest from the shared pool, which it
charges to v. A freed flit of VC v goes back to the shared pool while v has
flits charged there, otherwise to v's reserve. With n(v) the flits of v
granted and not yet freed, the state is therefore:

* reserve(v) = R(v) - min(n(v), R(v)), where R(v) is the reserve of v;
* charged(v) = max(0, n(v) - R(v));
* shared = shared pool size - the sum of charged(v) over all VCs.

VC v has room when reserve(v) + shared is at least the longest message of its
class: 5 for DAT and 1 for the other classes. A request VC counts only the
shared flits above 16 (``REQ_KEEP``), so it has room when reserve(v) +
max(0, shared - 16) is at least 1. Requests that stall at a blocked link can
therefore fill at most the shared pool less 16 flits, and the snoop, response
and data classes keep enough of the buffer to cover the credit loop at full
rate. Without it, requests to a home that has stopped taking them fill the
shared pool, and the other classes to that home are held to their reserves,
which costs them the rate that the protected credit pool promises. The flag ignores the length of
the head actually waiting, so it is conservative by up to 4 flits for a short
data message. A VC whose buffered flits have all drained always has room,
because its reserve covers its longest message, so no class can be locked out
of an output by another.

Room flags are registered. A grant in cycle t is reflected in the room flags
from cycle t+1. After a multi-flit grant the flags of that output read empty
in cycle t+1, when the output is busy and does not use them. A freed flit on
``buf_crd_i[o]`` in cycle t is reflected from cycle t+2, because the input is
registered first. A flit freed late only makes the flags more conservative.
The egress must report each freed flit exactly once, with the class and VC it
was granted on.

Class order
-----------

An output of the allocator moves at most one flit a cycle into its egress
buffer, and the egress sends at most one a cycle on tx. So the egress buffer
of a congested port holds only the few flits in flight, and the egress's own
deficit round robin (``egress.rst``) can only send what the allocator has
granted. The classes' shares of a port are therefore set here: every output
keeps a deficit round robin over the four classes with the weights of
``CLASS_WEIGHT`` (``class_weight_i``, a weight of 0 acting as 1), and grants
the classes in its order. Under load the egress then receives its classes in
the shares of their weights and sends them on in the same shares.

The unit that keeps the egress-buffer credits of an output (``csw_alloc_credit``)
also keeps its class order. Its state is a deficit D[c] per class c, in
flits, and a turn T. W[c] is the weight of class c. A round sets every class
to D[c] = W[c] + min(D[c], 0), its weight less any debt it carries. The
order puts the classes with D > 0 first, then the others, and within each
group takes the classes in the order of their numbers going round from T.

A grant is plain when the output made it at a class level, by the order,
and aged when it made it at the aged level, ahead of the order (see Pair
class and level). A grant of L flits of class g is charged in these steps:

1. A plain grant starts a round first if D[g] <= 0. The order allows such
   a grant only when no class with deficit has a requester at the output.
   An aged grant starts a round first only if no class has D > 0.
2. D[g] drops by L, and is cut at -(``MAX_MSG_FLITS`` - 1).
3. If no class has D > 0 now, a round starts.
4. After a plain grant, T stays at g if D[g] > 0 and otherwise passes to
   g + 1. An aged grant leaves T where it is.

So an aged grant is charged to its class, but it neither restarts the round
nor takes the turn from the classes that still have deficit. Heads of a
class with a small weight turn aged while the others send their weights,
and if each of their grants started a round, every class would get its full
weight back each time and the class after the aged one would take the turn.
With ``CLASS_WEIGHT`` = 0x01FFFFFF and an aged data grant every 256 cycles,
requests would then take most of the output.

A grant may overdraw its class, which carries the debt into the next round,
so that a class whose messages are longer than its weight still gets its
share. A grant made while its class has deficit leaves a debt of at most
``MAX_MSG_FLITS`` - 1 flits, which is the bound on a debt. Only a grant of
a class without deficit can take it below that bound and be cut: a plain
grant that starts a round of its own, which is made while no class with
deficit asks, or an aged grant. The cut keeps a class that had the output
to itself from being held back for long once the others return, and a
class whose heads keep turning aged from piling up debt.

The grant is charged in the cycle after it from the registered grant, the
same register that charges the credits, so the deficits lag by one grant.
The order that the grant stage uses in cycle t is registered in cycle t-1.
With no grant at the output in cycle t-1 it holds the flags and the turn of
the deficits after that charge. After a grant of class c in cycle t-1 it is
the order that those deficits give after one more flit of c, charged by the
rule above as a plain or an aged grant, a new round before or after it
included. Note that this makes the order exact after a single-flit grant, so
a class shown with deficit always has deficit when its grant is charged. A
longer grant keeps the output busy in cycle t, and by its next grant the
charge has caught up. The one case that the order leaves out is a round
before the charge that still leaves no class with deficit and so starts a
second round, which needs every other class in debt of its weight or more.
There the order shows the deficits of the first round for one cycle. Aged
grants can leave any class in debt, but a round leaves every class at least
its weight less ``MAX_MSG_FLITS`` - 1, so with steady weights this needs
every class at a weight of at most 2. For example, with every weight 1 and
deficits of -1, -2, -2 and -3 (REQ to DAT) after a round, a single-flit
snoop starts a round before its charge that leaves 0, -1, -1 and -2, and
its charge leaves no class with deficit, so a second round gives requests a
deficit of 1, which the order shows only a cycle later.

For example, with weights 1, 2, 3 and 4 (REQ to DAT) and every class offered
at the output in every cycle, a round grants one request flit, two snoop
flits, three response flits and two 2-flit data messages, which is 10%, 20%,
30% and 40% of the output's flits. With ``CLASS_WEIGHT`` = 0x00010108 and
2-flit data messages a round starts with deficits of 8, 1, 1 and 1. The
requests take eight flits, the snoops and the responses one each, and the
data class (weight 0) overdraws by one flit with its message. The next round
starts at 8, 1, 1 and 0, so the data class takes nothing in it. Over the two
rounds the output takes 16 request flits and 2 flits of each other class,
which is 72.7% and 9.1%.

The order is a register of one deficit flag per class, beside the turn, and
the charge keeps its own copy of the deficits' flags. Whether a charge of
each class starts a round first is a register too, set with the grant from
the flags after the charge and the grant's level, so that it drives the
operands of the charge's adders straight from a flop. For each class we
form, from the registers and the weights, the deficits, flags and turn that
a charge of that class would give, with and without a new round before it
and after it, and the registered class and level of the grant only select
among them, so the charge is one adder deep. From the deficits after the
charge we then form, for each class as the one granted in the current
cycle, plainly or aged, the order and turn after one flit of it. The class
and level of every candidate (``cand_aged_i``) settle in the request stage,
before the grant, and are decoded there into one of eight class and level
pairs. The grant selects the granted pair with one AND-OR over the
candidates, as in the room flags' correction, and the pair selects one of
the eight orders and turns. We do not select an order for every candidate
ahead of the grant, because each order would then drive one select per
candidate, and the path from the class weights into the order register
would grow by that load. The order reaches the grant stage as one flag per
ordered pair of classes (``class_over``), which adds a few gates to the
pair class and the level choice and none to the room flags.

The first stage of the multistage fabric keeps the same order on each of its
paths, and every fabric element on each of its outputs, all with the weights
of ``CLASS_WEIGHT``. The weights are meant for the egress ports, but a fixed
class order at any stage would decide the shares of a congested port before
the later stages see the traffic.

Crossbar
--------

``csw_xbar`` has ``NUM_IN`` inputs and ``NUM_OUT`` outputs of a
``fab_meta_t`` and a ``FLIT_W`` data word. Output o takes the input whose
meta is valid with ``dst_port`` equal to o, through a one-hot AND-OR mux,
and registers it. The mux and register are ``csw_xbar_reg``, which the
fabric elements and the first stage share with their own selects, so a flit presented in cycle t appears at the output in
cycle t+1. The output meta is reset, and its ``valid`` is low in a cycle
with no flit for that output. The data register is not reset and holds its
last value while no flit arrives. The allocator guarantees at most one input
per output, and the crossbar asserts it.

Timing
------

The path that sets the clock runs from the registered heads through the
eligibility gates, the request arbiter of each input (a round robin over up
to 32 outputs), the level arbiters of each output (round robin over up to 32
inputs, then the pick of one of five levels by the registered class order), to ``gnt_o[i].valid``, or with
``GNT_REG`` to the grant registers. Without ``GNT_REG`` the input uses the
grant in the same cycle. With it the path ends at the allocator's border,
and the ingress starts from the registered grant in the next cycle (The
border). Busy flags, room flags, aged-turn registers,
reservations and all pointer sets are registers, and the only logic behind
the grant is their next-state logic. The pair class is formed from the heads, the room flags
and the registered class order alone, without the busy flags, because a busy
pair is never granted. That
keeps the aged-turn registers off the eligibility terms that the grant stage waits
for. The room flags are corrected for a single-flit grant of the current
cycle. That correction is formed for every input from its pair's class, VC
and length while the grant stage works, and the grant only selects one of
them. The counters and the deficits are charged from a registered copy of
the grant in the next cycle. The class order is corrected for the current
grant in a similar way: every candidate's class and level are decoded
ahead of the grant, and the grant only selects the granted pair, which then
selects one of eight orders formed from registers (see Class order).

The class order added a fifth level arbiter per output, the order into the
pair class and the level pick, and the deficit logic of every output. With
it, the order's correction for the current grant and the aged level's own
charge, ``make synth SYNTH_TOP=csw_alloc SYNTH_PARAMS=GNT_REG=1`` gives
116,241 cells (7,712 registers), +2 ps by the layout estimate and -42 ps
with estimated wires (-139 ps in total) on the RTL of commit 6ab61f0. The
latest paths run from ``class_weight_i`` into the order register by both
figures. With the grant's level selecting beside its class (commit 4ff3b71)
it gave 115,702 cells, +4 ps and -58 ps, and with an order picked for every
candidate ahead of the grant (commit 4cf485d) 126,610 cells, +27 ps and
-7 ps, but each order then drove one select per candidate, which lengthened
the same path in the first stage and the coherent build. Before
the aged level had a charge of its own the same command gave 115,332 cells,
+4 ps and -137 ps, with no endpoint of the class order negative with
estimated wires. With the round-first select formed in front of the charge's
adders from the deficit flags and the aged flag, rather than registered, it
gave +6 ps and -157 ps, with the worst path through that select into the
order. The order formed from the charged deficits alone gave 108,677 cells,
+11 ps and -137 ps. With the correction formed from the deficits after the
charge, a second adder behind the charge, it gave 112,649 cells and -120 ps,
with the latest paths from ``class_weight_i`` into the order, which is why
its flags are formed from registers. The figures below were measured before
the class order and are kept for comparison.
``make synth SYNTH_TOP=csw_alloc`` (16 inputs and outputs, two VCs per
class, 500 ps of input delay on every request) meets 2.5 ns at the slow
corner by the layout estimate, with 41 ps to spare, and misses it by 37 ps
with estimated wires (66,001 cells). Without reservations it gave 53 ps and
77 ps (61,419 cells). Both latest paths run from a request through the
request and grant stages to ``gnt_o``. The reservations reach the grant
only through the hold flags, but the request bits now also feed the
reservation logic. The path with estimated wires has an unrepaired
inverter driving 23 loads on it, which costs it 143 ps.

With the registered grant of the flat fabric, ``make synth
SYNTH_TOP=csw_alloc SYNTH_PARAMS=GNT_REG=1`` gives 78,034 cells (4,240
registers, 192 of them the grant and its two activity flags per port), +36 ps
by the layout estimate and -75 ps with estimated wires. No path ends at
``gnt_o`` any more. The latest by the layout estimate runs from a room flag
through the request and grant stages into the room flag of another output,
the worst with estimated wires from a freed-flit register into a room flag,
and the worst into the grant registers has 147 ps to spare with estimated
wires (from a request through both stages). ``gnt_o`` leaves its registers
239 ps into the cycle and has 1,717 ps to spare at the border. The choice
between a head and its queue's second costs about 11,000 cells. Taking the
second's fields into the requests before the room lookup gave 74,955 cells,
+2 ps and -109 ps, with the worst path from a request through that choice
into a request pointer, so the room of the head and of the second are now
looked up side by side and the choice is made on their results.

On the ingress side, ``make synth SYNTH_TOP=csw_ingress`` at its default
parameters, which have ``GNT_REG`` set and let the grant arrive 500 ps into
the cycle like every input, gives 55,800 cells, +5 ps by the layout estimate
and +17 ps with estimated wires, against 51,792 cells, +5 ps and +94 ps on
the RTL before the registered grant. Its latest paths run from the rx
registers into the aged flags of the queues, as before. The worst paths into
the buffer's read registers (764 ps to spare) and into the RAM's read
address (519 ps) now start at the read-ahead's registered appends, not at the
grant (880 ps and 986 ps from the grant before). The grant's own worst path
runs through the lookup of the new second into the second registers, with
25 ps to spare from 500 ps. Inside the build the grant leaves the
allocator's registers about 240 ps into the cycle, so it reaches the ingress
at about the time that the unit alone assumes.

In ``make synth`` of the whole coherent build the grant used to set the
clock: the worst path ran from a room flag through the grant into the aged
flag of an ingress queue (-206 ps by the layout estimate, -661 ps with
estimated wires). The ingress queue now compares its aged flag on the age
that it would have without a pop, which the pop then only clears, and its
age and second-message registers take the pop a cycle late from the
fix-up registers, so the grant meets one gate or mux in front of the head
registers. On that RTL the build misses 2.5 ns by 85 ps by the layout
estimate and by 449 ps with estimated wires (2,835,505 cells), and neither
worst path touches the allocator: both run inside an ingress, from its rx
registers into the operation queue of its slice requests. By the layout
estimate the grant reaches the ingress 1,910 ps into the cycle and meets the
queue registers with 45 ps to spare. With estimated wires the worst path
from a room flag ends in the read registers of the ingress buffer
(-439 ps), and the worst into the ingress queues in a head register
(-325 ps). The run was stopped for lack of memory after it had written its
reports and before it wrote the netlist.

The registered grant (The grant, The border) removes those paths: the
ingress now starts from the allocator's grant registers, so neither the room
flags nor the request and grant stages reach its read registers or queue
registers in the same cycle.

``make synth SYNTH_TOP=csw_coherent`` (four threads) on the registered
grant, at commit 9b8f7db, missed 2.5 ns by 93 ps by the layout estimate and
by 694 ps with estimated wires (3,038,327 cells, 501,978 registers). Its
latest path by the layout estimate ran from a grant register through the
choice of the second message, the room lookup and both stages into a
request pointer of the matching core. The grant register drove the long
wires to the ingresses as well as that decode. The grant also reached
the ingresses 183 ps into the cycle, 25 ps after the time that the ingress
needs it by, because the ingress decoded it into the pop of each queue and
the selects of the granted head and second. The results of the two changes
are:

.. list-table:: ``make synth SYNTH_TOP=csw_coherent``, slow corner, 2.5 ns
   :header-rows: 1

   * - Commit
     - Change
     - Cells (registers)
     - Slack by the layout estimate
     - Slack with estimated wires
   * - 9b8f7db
     - before
     - 3,038,327 (501,978)
     - -93 ps, from a grant register into a request pointer
     - -694 ps
   * - de665ca
     - the one-hot substitution register
     - 3,041,954 (503,003)
     - -78 ps, inside an egress (into its credit flags)
     - -694 ps
   * - cf1326b
     - and the one-hot queue beside the grant
     - 3,026,900 (504,027)
     - -88 ps, inside an egress (into its credit flags)
     - -694 ps

On de665ca no path of the allocator is the latest any more, and the grant
meets the ingress with time to spare. Its worst path inside the ingress
runs into the second-message registers of the queues (the lookup above) and
has 17 ps to spare. On cf1326b no path from the grant or the one-hot queue
is among the listed paths of the layout estimate, whose lists reach about
48 ps of slack in every ingress. The worst path with estimated wires is the
same on all three, inside an egress. With estimated wires the allocator's
worst endpoints are still its request pointers: -477 ps on 9b8f7db from a
grant register, -386 ps on de665ca from an ingress queue's head and -497 ps
on cf1326b from a room flag. That path is the allocator's own, from a registered flag through eligibility,
the request and grant stages and the OR of the grants of an input into
the pointer's enable, and is not made shorter by these changes. The
difference between -78 ps and -88 ps is within the run-to-run spread that
"Build and check flow", Synthesis, describes.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Module
     - Assertion
     - Checks
   * - ``csw_alloc``, ``csw_alloc_match``
     - ``OneGrantPerOutput``
     - at most one input is granted each output per cycle
   * - ``csw_alloc_match``
     - ``OneRequestPerInput``, ``GrantOnRequest``
     - an input requests at most one output, and is granted only there
   * - ``csw_alloc_match``
     - ``AgedMaskThermometer``
     - the aged pointer of each input is a valid pointer
   * - ``csw_alloc``
     - ``GrantEligible``
     - a grant names a valid head of that class and output, input and
       output not busy, the pair not held, room on the granted VC, and an
       ordered head's own VC
   * - ``csw_alloc``
     - ``InputBusyWindow``, ``OutputBusyWindow``
     - no grant to the input or output in the ``len`` cycles after a grant
   * - ``csw_alloc`` with ``GNT_REG``
     - ``RegrantTakesSecond``
     - a queue granted in the cycle before is granted again only for its
       second message
   * - ``csw_alloc`` with ``GNT_REG``
     - ``TakeNextIsGrant``, ``VoqIsGrant``
     - the substitution register and the one-hot queue on ``gnt_voq_o``
       name the queue of the registered grant
   * - ``csw_alloc`` with ``GNT_REG``
     - ``InputStreamsApart``, ``OutputStreamsApart``
     - a grant finds its input and output free of earlier messages from the
       cycle it may start in: the cycle after it if fast, the one after that
       otherwise
   * - ``csw_alloc``
     - ``OneReservationPerInput``, ``ReserveMaskThermometer``
     - an input holds at most one reservation, and its reservation pointer
       is a valid pointer
   * - ``csw_alloc_credit``
     - ``DedicatedInRange``, ``SharedConserved``,
       ``SharedOnlyWhenDedicatedEmpty``
     - counters stay within their reserves, and shared plus charged flits
       equal the shared pool size
   * - ``csw_alloc_credit``
     - ``ChargeCovered``, ``GrantHasRoom``
     - a grant never takes more flits than reserve and shared hold
   * - ``csw_alloc_credit``
     - ``ReturnOwed``
     - a freed flit belongs to a VC that has flits outstanding
   * - ``csw_alloc_credit``
     - ``ClassOrderTotal``
     - of two classes exactly one goes ahead of the other in the class order
   * - ``csw_alloc_credit``
     - ``ChargeByRule``, ``ChargeClassOneHot``, ``FlagsAreDeficits``
     - every charge leaves the deficits that the rule of Class order gives
       step by step, the one-hot copy of the charged class matches it, and
       the charge's copy of the flags is that of the deficits
   * - ``csw_alloc_credit``
     - ``OrderExact``, ``LongGrantBusy``
     - the order after a single-flit grant has the flags and turn that the
       charge of that grant gives in the next cycle (unless the weights
       moved or the charge starts two rounds), and a multi-flit grant is
       followed by a cycle without a grant at that output
   * - ``csw_alloc_credit``
     - ``DebtInRange``, ``ShownClassHasDeficit``, ``NoDebtClamped``
     - no debt exceeds ``MAX_MSG_FLITS`` - 1, a class that the order showed
       with deficit has deficit when its grant is charged (with the weights
       steady), and a charge that starts no round is never cut at the bound
   * - ``csw_alloc_match``
     - ``AgedLevelFirst``
     - level 0 goes ahead of every other level at every output
   * - ``csw_xbar``, ``csw_xbar_reg``
     - ``OneInputPerOutput``, ``DestinationInRange``
     - at most one input selects each output, and ``dst_port`` exists
