Multistage fabric
=================

The pooling build replaces the flat crossbar with three stages of buffered
8x8 crossbar elements (``FABRIC = 1``). With ``P = NUM_PORTS`` there are
``E = P/8`` elements per stage and ``L = 8/E`` planes. Input element k serves
ports 8k to 8k+7 and output element j serves ports 8j to 8j+7. Output o of
input element k goes to middle element ``m = o mod E`` on plane ``l = o div
E`` and arrives on that element's input ``k*L + l``. The middle element sends
plane l traffic for output element j out of its output ``j*L + l``, which
arrives on input ``m*L + l`` of output element j. Every input-output pair
therefore has eight paths, one per output of its input element: at 32 ports
two planes through each of four middle elements, and at 16 ports four planes
through each of two.

As an example at 32 ports, a message from port 5 to port 27 leaves input
element 0. If it takes path 6, it goes to middle element 2 on plane 1 (input
1 of that element), leaves the middle element on output 3*2 + 1 = 7, and
enters output element 3 on input 2*2 + 1 = 5, which sends it to its output
3, that is egress port 27.

The multistage fabric is built for 16 and 32 ports only. ``FABRIC = 1`` with
any other ``NUM_PORTS`` stops elaboration with an error, because an 8-input
element cannot take the links of a 24-port network.

Each stage routes on its own tag, following the inter-stage bit-permutation
model of "Multipath self-routing model of sorting-concentrator networks"
(section 2.2): the path in stage one, the high bits of the egress port
together with the plane in stage two, and the low three bits of the egress
port in stage three.

=====================  ==================================================
Stage                  Element output
=====================  ==================================================
one (input)            the path chosen at grant, 0 to 7
two (middle)           ``(egress port div 8) * L + plane of the input``
three (output)         ``egress port mod 8``
=====================  ==================================================

Flow through the stages
-----------------------

Every stage works on whole messages. A message is offered to an allocator
only once its tail is in the buffer, a grant streams all of its flits on
consecutive cycles, and the granted output link carries nothing else until
the tail has gone. So messages never interleave on a link, and a VC is locked
to one message from its header to its tail without any extra state. The
grant also charges the whole message against the downstream buffer, so a
stage never sends a flit that has no room.

The ingress buffer of each port is the input buffer of stage one, and the
ingress queue heads are its requests. The egress buffer of each port is the
output buffer of stage three, and the egress ``buf_crd_o`` credits go to the
stage-three allocator. Middle and output elements have an input buffer on
each input, sized as the next section gives.

Every link between stages uses the credit model of the egress buffer (see
``allocator.rst``, section Egress-buffer credits). The receiving buffer has a
reserve of one flit per VC (five per data VC) and a shared rest. The sending
allocator keeps the counters and returns room only for a whole message, and
the receiver returns one credit, naming class and VC, for every flit that
leaves its buffer.

Element buffers
---------------

An element input buffer is sized from the credit loop of the link into it.
A message granted in cycle g by the upstream allocator is on the link in
cycle g+2. The element registers it, can grant it in g+3 and reads it in
g+4, its credit is on ``crd_o`` in g+5, and the upstream allocator registers
the credit in g+6 and its room flags in g+7, when it can grant the same flit
of room again. So the loop is 7 cycles, and because a grant charges its
whole message at once, a link streaming single flits or short messages at
full rate has up to 7 + 4 = 11 flits outstanding. A 5-flit data message adds
its tail wait, because the element can grant it only when its tail has
arrived, four cycles after its header, so a link streaming data at full rate
has up to 15 flits outstanding. A message that crosses in its grant cycle
(section The element) returns its first credit a cycle earlier, but a link
at full rate has no idle cycles for that, so the sizing takes the longer
loop. On a link out of stage one a grant that is not fast puts its message
on the link a cycle later (section Stage one and the path choice), so that
loop is 8 cycles, with 12 and 16 flits outstanding. Under uniform traffic
messages also wait for their
element output, so we add 22 flits of room for that queueing. The buffer is
the VC reserves plus this 32-flit shared part:

=================  ===========  ============  ==============
``VCS_PER_CLASS``  VC reserves  Shared part   Buffer (flits)
=================  ===========  ============  ==============
1                  8            32            40
2                  16           32            48
4                  32           32            64
=================  ===========  ============  ==============

As in the egress buffer, requests stop taking shared flits while only a few
are left (``REQ_KEEP`` in ``allocator.rst``), so requests that wait for a
blocked egress cannot hold the other classes to their reserves. In an
element buffer 10 flits are kept back, which with a VC's reserve flit cover
the 11 flits of the credit loop, so snoops and responses cross such a link at
full rate, and data at about 10 of
every 14 cycles with the data reserves adding the rest, while requests use
at most 22 of the shared flits. On a link out of stage one, whose loop is a
cycle longer, a single stream of snoops or responses on one path is one flit
short of full rate. The egress buffers keep 16.

The queueing room was set by measurement. With the 64-flit buffers (48
shared flits, no keep-back) ``make dv-perf`` measured 89.1% at saturation in
the pooling build. With the keep-back of 10 and shared parts of 24 and 32
flits it measured 80.3% and 83.6%, and with a keep-back of 16 and 24 shared
flits 76.1%.

The VC of a message can change at each stage, since every allocator picks a
VC of the message's class with room on its own downstream link. An ordered
message keeps the VC given by its domain (domain modulo ``VCS_PER_CLASS``)
through every stage, so the egress sends it on that VC.

Queues per egress port
~~~~~~~~~~~~~~~~~~~~~~

Every element input buffer queues its messages by (class, egress port). A
middle element keeps a queue for every port of the switch (128 queues an
input at 32 ports, 64 at 16), and an output element one for each of its
eight ports. A message that waits is then only ever behind messages for its
own egress port, so an egress port that takes no message of some class holds
back that class's messages to itself and nothing else. The queues are lists
through the buffer's message links, so they share the buffer and cost only
their head, tail, count and age registers.

An element output serves several queues of an input. Output ``j*L + l`` of a
middle element leads to the eight ports of output element j, and only
inputs of plane l (inputs ``i`` with ``i mod L = l``) reach it. In every
cycle each input offers each output one queue per class: the first one in
round-robin order, starting after the queue last granted there, among the
queues that hold a whole message and whose queue behind the output is open
(next section), aged heads first. The pick works on registered counts, age
flags and cap flags only, and adds an 8-way priority pick in front of the
allocator's request stage. A message that completes in the cycle into an
empty queue is offered in that cycle only when no waiting queue of its class
is eligible for the same output. Otherwise it joins its queue and the round
robin from the next cycle. That keeps the arrival, which has the most
logic in front of it, off the pick (section Timing of the element). An output element has one queue per (class,
output), so it offers that queue directly.

Queue caps
~~~~~~~~~~

The reserves and the keep-back separate the classes, but within the shared
part one queue could still take everything. Requests for an egress port that
accepts none would fill the request share of every link into its output
element and of every middle-element buffer that sends to it, and requests to
every other port would then find no room. We therefore cap what one queue
of an element buffer may hold. The sender on each link (a stage-one path or
a middle-element output) counts the flits of every (class, egress port)
queue of the buffer behind the link. It adds a whole message at grant and
takes one flit off for every credit, which names the egress port of the
flit's queue (``crd_dest_o``, the whole port number from a middle element
and its low three bits from an output element). A message is offered only
while the queues of its egress port hold fewer than ``OUTPUT_CAP`` flits
together and its own queue holds fewer than its class's share of them.

The share of class c for a port is ``OUTPUT_CAP * w(c) / W``, rounded down,
at least 1 and at most ``QUEUE_CAP``. Here w(c) is the weight of c in
``CLASS_WEIGHT`` (a weight of 0 counts as 1), and W is w(c) plus the weights
of the other classes present for that port. A class is present while its
queue for the port holds flits in that buffer, and also while a message of
it for the port waits at the sender: in stage one a head of that class for
the port at any input of the element, in a middle element a whole message
queued for the port at any input of the output's plane. The sender
registers these waiting flags, so they are a cycle old.
A class alone for a port may hold ``QUEUE_CAP`` flits. With the reset
weights (4 each) two classes for one port get 10 flits each and four get 5.
With ``CLASS_WEIGHT`` = 0x00010108 and all four classes present, requests
get 12 flits and the others 1 each, while snoops alone with data get 10.
``csw_fab_share`` keeps the share of every class for every set of other
classes present (32 entries), and refreshes one entry a cycle from the
weights, so a weight write reaches every share within 34 cycles.

The flags are registered and see a grant two cycles late, so one more
message can follow, and a queue holds at most ``QUEUE_CAP`` plus 5 flits. A
middle element registers the credits of its outputs before it counts them,
because they come from the output elements across the die, so its flags see
a freed flit two cycles after ``crd_o`` of the output element shows it,
which only keeps a queue closed a cycle longer.

===============  =====  ==================================================
Parameter        Reset  Meaning
===============  =====  ==================================================
``QUEUE_CAP``    12     flits of one (class, egress port) queue
``OUTPUT_CAP``   20     flits of all queues of one egress port
===============  =====  ==================================================

Both are parameters of ``csw_fab`` and apply to the middle-element buffers
(counted by stage one) and to the output-element buffers (counted by the
middle elements). The egress buffers behind the output elements hold one
egress port each, so they need no cap.

The values were sized as follows. A queue that streams at the full link rate
needs the 11 flits of the credit loop above, so a cap of 12 costs a single
stream nothing. The loop of a link out of stage one is a cycle longer, so a
stream held to one such path, as an ordered domain's is, may meet the cap
now and then, which has not been measured. A blocked request queue then holds at most 13 flits, its
reserve flit and 12 more, which leaves 10 of the 23 request flits of a link
(one VC per class) to the requests for the other ports, one flit short of a
credit loop.
The port cap matters for a port that all classes oversubscribe: four
queues of 12 flits for one egress port would fill a 40-flit buffer and hold
up the other ports' traffic on that link, so the queues of one port share 20
flits. The flag sees a grant two cycles late, and one link carries one
message at a time, so the queues of one port reach at most 19 + 5 = 24
flits, and the other ports keep at least 16 of a 40-flit buffer, more than
the 11 flits of a single-flit credit loop.

The shares are there for a congested egress port, whose class orders in
stages two and three and at the egress find a class only if it has flits
waiting. Stage one grants an rx port one path a cycle, and a path grants
only the rx ports that asked for it in that cycle, so the room freed on a
path would otherwise go to whichever class asked first, and the classes
would enter the fabric about as often as there are rx ports carrying them.
With the shares, room freed by a class below its share can be taken only by
classes below theirs, so every class keeps flits for the port in every
buffer that carries it. A class that takes the fraction r of a congested
egress has a share of about ``20 * r`` flits, which covers the ``8 * r``
flits of its credit loop even when its messages are held to one path. A
class that is present but stalled (requests for a port that accepts none)
still counts in W, so the other classes then keep fewer flits for that port
than the port cap alone would leave them.

A class counts while it waits at the sender because a heavy class drains
its downstream queue quickly. If only the flits held downstream counted, a
heavy class whose queue had just emptied would give the light classes the
shares they get without it. They then fill the port cap, and the heavy
class waits at the sender, closed by the port cap although it is far below
its own share, until the light classes drain at their own slow rate. In the
pooling build, with ``CLASS_WEIGHT`` = 0x08010004, data of 1 to 4 payload
flits from port 17 and single-flit requests, snoops and responses from
ports 0, 23 and 27, and 11 and 22, all to egress 24, the data class was
closed on the eight paths of its first-stage element for about 95% of the
cycles, by the 20 flits that snoops and responses held behind each, and it
took 40.5% of the egress against 57.1% (``make unit-test UNIT=fab``,
``fab32_weights``). The output-element buffers behind the middle elements
held 12 request flits and 3 each of snoops and responses, and under 1 flit
of data on average, for the same reason. With the waiting flags data took
57.2%.

Why not admission at the egress
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The elements first queued by (class, element output), so every egress port
of one output element shared a middle element's queue on a plane. A request
for a port that accepted none, once at the head of that queue, held back the
requests behind it for the other seven ports of the output element, and no
cap could change that. ``fab_blocked_home``
measured 0.17 request flits per cycle on port 30, beside the held port,
against the 0.4 that the interface specification sets (Performance). The
same holds for any class: ``order_full`` stalls a home's data credits, and
a data write to the port beside it waited in the same kind of queue.

The other cure would be to admit a request into the fabric only against
room reserved for it in its egress buffer, so that no element ever held a
request that could not leave. Stage one grants up to eight messages per
cycle in each input element, and counters per (input element, egress port)
that the grant updates through registers would overshoot by up to 16 flits,
more than the request share of an egress buffer (34 flits in the pooling
build, 20 in the 32-port corner) split four ways. The egress would also
have to say which input element each freed request flit came from. And it
would cover requests only, while the data case above needs the same. So we
keep the buffers and their credit model, and change only the queues. With
them, a port that takes no request holds up nothing that the switch has
accepted for another port, as the interface specification requires
(Performance).

The cost is registers. A middle-element input keeps 4P queues instead of
32, each with its head, second and tail slots, the length, order bit and
VC of its two first messages, a count, a waiting flag and an age (47 bits),
and every stage-one path counts 4P queues instead of 32 (about 26,000
registers more in the pooling build). A middle element of the pooling build
has 71,616 registers in 360,691 cells (section Timing of the element).

Order
-----

All messages of one ordering domain that are pinned to one path take the
same element queue at every stage, since a pinned domain also keeps its
egress port: stage one grants them to their path only, and stages two and
three queue them by their egress port. Each element queue is first in,
first out per (class, egress port), so messages of a domain leave in the
order they entered. Across paths there
is no order, which is why the ordering tracker pins the path while a domain
has a message in the fabric.

The element
-----------

``csw_fab_elem`` is one 8x8 element of stage two or three.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock and asynchronous reset, active low
   * - ``age_limit_i``
     - in
     - 8
     - ``AGE_LIMIT`` register, in ticks; 0 turns the age override off
   * - ``tick_i``
     - in
     - 1
     - the unit of queue-head ages, one cycle in every 128 in the fabric
       (section Aged heads in the elements)
   * - ``in_meta_i[i]``
     - in
     - ``fab_meta_t``
     - flit on input i (``valid``, ``src_port``, ``dst_port``, ``cls``,
       ``vc``, ``head``, ``last``)
   * - ``in_data_i[i]``
     - in
     - ``FLIT_W``
     - flit data; the header is in the low 128 bits of a head flit
   * - ``in_tag_i[i]``
     - in
     - 3
     - element output of the message, read with its head flit; the element
       takes the output from ``dst_port`` and only checks the tag against it
   * - ``crd_o[i]``
     - out
     - ``buf_crd_t``
     - one flit of input i's buffer freed (``valid``, ``cls``, and the
       ``vc`` the flit arrived on), registered
   * - ``crd_dest_o[i]``
     - out
     - log2 ``NUM_DEST``
     - egress port of the queue of the flit freed on ``crd_o[i]`` (its low
       three bits in an output element)
   * - ``out_meta_o[o]``
     - out
     - ``fab_meta_t``
     - flit on output o, registered; ``vc`` is the VC granted here
   * - ``out_data_o[o]``
     - out
     - ``FLIT_W``
     - flit data, registered, unchanged from the input
   * - ``buf_crd_i[o]``
     - in
     - ``buf_crd_t``
     - one flit of the downstream buffer on output o freed
   * - ``buf_crd_dest_i[o]``
     - in
     - 3
     - low three bits of the egress port of that flit's downstream queue,
       read only with a cap
   * - ``empty_o``
     - out
     - 1
     - no flit in any input buffer, being read or in an output register

The parameters are ``VCS_PER_CLASS`` (1 to 4), ``FLIT_W`` (256 or 512),
``BUF_DEPTH`` (flits in each input buffer), ``OUT_DEPTH`` (flits in each
buffer behind an output: an element buffer behind a middle element, the
egress buffer behind an output element), and ``OUT_QUEUE_CAP`` and
``OUT_OUTPUT_CAP``, the caps of the buffers behind the outputs (a queue cap
of 0 turns them off, as the output elements have it), and ``NUM_DEST``, the
egress ports the element queues by (the 16 or 32 ports of the switch in a
middle element, 8 in an output element). The next element queues a message
by the low three bits of its egress port.

An upstream sender must keep these rules, and the element asserts them:

* the flits of a message arrive on one input on consecutive cycles, header
  first, and the header's length field gives the count of payload flits;
* only data messages have payload;
* no more than ``BUF_DEPTH`` flits are outstanding on an input (sent and not
  returned by ``crd_o``), and a message is sent only when its VC has room for
  it under the credit model above.

Each input writes every flit into its buffer RAM in the cycle it is on the
link and takes a free slot for it, and registers the flit with its slot and
its decoded queue. From that register it chains the flits of a message and
queues the message by (class, egress port) once its tail is there, so a
message for a blocked port never stands in front of one for another port,
and the caps of the section Queue caps keep one port from taking the shared
buffer space. Snoops, responses and data keep their reserves and the
keep-back, so a blocked request never holds them up. The allocator is
``csw_alloc`` with eight inputs and eight outputs (see ``allocator.rst``):
every input offers, per class and output, the queue head picked as in the
section Queues per egress port, every output grants one input, with aged
heads first, then the classes in the output's order of its class weights,
round robin within a class (``allocator.rst``, Class order). The aged
classes that an input offers an output take turns (section Aged heads in the
elements). A grant of a message of n flits keeps its input and output busy
for the next n - 1 cycles.

Each queue keeps in flops its head, second and tail slots, the length,
order bit and VC of its head and second message, a message count with its
own waiting flag, and an age. The source and destination ports of every
flit sit in a small array per slot beside the buffer, read with the read
slot, so the queues do not carry them.

A message whose queue is empty is offered in the cycle its tail leaves the
input register (in a middle element, when no other queue of its class waits
for the same output). A message granted later is read from the RAM in the
cycle after its grant, one flit per cycle, and each flit crosses the 8-to-1
output multiplexer into the output register. A message granted in that first
cycle crosses at once instead, from the input register for a single flit,
or from the RAM output for a longer message, whose header the input reads
while the tail is on the link if the read port is free. It does so only
when its input has no flit in the read slot and no read slot sends to its
output in that cycle. The allocator's schedule places every grant's first
flit a cycle after the grant, so that output is free of other grants, and
the crossing message just leaves it idle one cycle early. An idle element
therefore adds two cycles: a flit presented on an input in cycle t is in
the input register in t+1, granted and crossing in t+1, and presented on its
output in cycle t+2. Under load, a message that does not cross at once adds
three cycles from its tail.

Aged heads in the elements
~~~~~~~~~~~~~~~~~~~~~~~~~~

An input of a middle or output element carries the messages of many rx
ports, so one (input, output) pair of its allocator can hold aged heads of
every class at once, in queues for different egress ports. The pair offers
its aged classes in turns (``allocator.rst``, Pair class and level), and
within a class the input offers its queues for that output in round-robin
order from the one after the last granted, aged heads first. Take a head
at the front of its element queue, older than ``AGE_LIMIT``, that has room
at its output in every cycle in which that output moves no message. Room
means that a VC of its class (its own VC if it is ordered) has credit in
the buffer behind the output and, in a middle element, that its queue and
its egress port's queues there are below their caps. The other aged heads
of its class that the input offers for that output must have room at the
same times. This matters only for ordered heads, which need credit on their
own VC. Then:

* its pair is granted within ``8 * 5 * 9`` = 360 cycles, and again within
  360 cycles of each grant (``allocator.rst``, Waiting bounds);
* its class is granted at the latest on the fourth grant of the pair;
* its queue is offered at the latest on the k-th grant of its class on
  the pair, where k is the number of egress ports behind the output: 8 in a
  middle element, 1 in an output element.

So the head is granted within ``4 * 8 * 360`` = 11,520 cycles in a middle
element and ``4 * 360`` = 1,440 cycles in an output element, counted from
the first cycle in which it is older than the limit. The elements count age
in element ticks, one in every eight ticks of the timer, which ``csw_fab``
forms for all of them. The head of an element queue therefore turns aged
``AGE_LIMIT`` element ticks (about ``8 * AGE_LIMIT`` ticks) after it reached
the front of its queue, give or take the element tick in progress. We count
in the longer unit because an unpinned flow spreads over the eight paths,
so the front of each of its element queues waits up to eight times as long
as its ingress head does. With the timer's tick, a class of small weight
whose messages are long (data at a weight of 1 beside classes of weight 7,
for example) would turn aged in the elements and take more than its share
of a congested egress. A message behind others in its
queue waits for each of them in turn, and a queue holds at most
``QUEUE_CAP`` plus 5 flits. A head that lacks room in a cycle in which its
output is free starts the count again. Such cycles come, for example, when
a flood to one egress port keeps that port's queues behind a middle
element at ``OUTPUT_CAP``, and then no bound is given, although every grant
of the pair still takes the classes in turn.

Timing of the element
~~~~~~~~~~~~~~~~~~~~~

Every element input and output is a register, with only the slot write, the
decode of the completing message's queue and the header read ahead between
the link and the input register, and the output credits enter the allocator
and the queue caps through registers of their own. The element's longest paths therefore run
from its own registers through the offer, the allocator and the grant into
the queues and the read slot of an input. ``make synth SYNTH_TOP=csw_fab_elem
SYNTH_PARAMS=NUM_DEST=32`` builds a middle element with every input
arriving 500 ps into the cycle, as the constraints set for the ports of the
switch. It keeps the element's other defaults, so it has 64-flit buffers
and no queue caps, where the pooling build's middle element has 48-flit
buffers and caps its outputs. We keep the allocation cycle short in four
ways:

* The completed message reaches the allocator beside the round-robin pick,
  as a fallback taken when no waiting queue is eligible, instead of through
  the 8-way pick. Its queue arrives as a one-hot register, decoded before
  the input register.
* The element hands each input the granted queue as a one-hot vector, in
  two forms, since every egress port is reached through one output only.
  The first is the match of the grant's class and output with the pick of
  that offer. It settles in the allocator's request stage, and the input
  selects the granted head with it without decoding a queue number. The
  second (``gnt_take_i``) is the allocator's one-hot grant of the class at
  that output, matched with the same pick, and is zero without a grant.
* Every queue forms its next state from registers twice, once as if it were
  not granted and once as if it were, and its bit of ``gnt_take_i`` picks
  one of the two. The grant's valid bit, an OR over the outputs, reaches
  none of the 128 queues of an input. The message link behind a queue's
  tail is written whenever a message completes behind a waiting one, even
  if the grant pops that tail in the same cycle, because the link of a
  popped message is never read again. The count steps by flipping bits
  rather than through an adder, and the waiting flag that every offer
  starts from is a register of its own.
* ``AGE_LIMIT`` is copied into a register in every element input and each
  queue's aged flag is a register, compared on the next age, so a new limit
  takes effect two cycles after it is written.

.. list-table:: ``make synth SYNTH_TOP=csw_fab_elem SYNTH_PARAMS=NUM_DEST=32``
   :header-rows: 1

   * - RTL
     - Cells (registers)
     - Slack by the layout estimate
     - Slack with estimated wires
     - Worst path
   * - link into the offer, ports in every queue
     - 446,149 (89,928)
     - -83 ps
     - -224 ps
     - ``in_meta_i`` through the arrival's offer and the grant into the
       read slot register, through the 128-way select of the granted
       queue's head
   * - link registered, ports beside the buffer
     - 374,042 (71,616)
     - +18 ps
     - -51 ps
     - an input's pick pointer through the offer, the allocator and the
       grant's select of the granted head into the read slot
   * - granted queue one-hot
     - 360,691 (71,616)
     - +2 ps
     - -27 ps
     - a queue's waiting flag through the offer, the allocator and the
       select of the granted head into the RAM read address
   * - the same RTL, synthesized again beside the next row
     - 360,625 (71,616)
     - +23 ps
     - -110 ps
     - a queue's waiting flag into the RAM read address
   * - aged classes in turns
     - 364,867 (71,680)
     - -12 ps
     - -96 ps
     - a queue's waiting flag into the head registers of another input's
       queue
   * - commit 43c531f, class shares of the caps with the waiting classes,
       element ticks and the class order corrected from registers
     - 372,531 (72,096)
     - -65 ps
     - -145 ps
     - a queue's waiting flag into the second-message registers of another
       input's queue
   * - commit d6a7909, next state of each queue selected by its bit of the
       won grant
     - 375,651 (72,096)
     - -7 ps
     - -165 ps
     - a queue's waiting flag through a crossing in the grant cycle into
       the crossbar's data registers

The slack with estimated wires has moved by up to about 110 ps over runs of
nearly the same RTL, as "Build and check flow" (Synthesis) says it can. The
turns of the aged classes add a 2-bit register per pair and a 4-way pick
beside the pair's class, which works from the offer while the request and
grant stages run. The worst path still starts at a queue's waiting flag,
and the difference against the RTL before is within the spread above. A
trial that kept the classes after the last one as a 4-bit mask gave -46 ps
by the layout estimate, so we kept the 2-bit form. With the granted queue
one-hot the failing endpoints with estimated wires are the RAM read address
and the read slot of an input, behind the select of the granted head among
128 queues, with a total negative slack of 1.2 ns against 346 ns with the
link into the offer.

The step from -12 ps to -65 ps did not come from the waiting classes of the
caps, since this run builds no caps. On the RTL just before them (90c94bc)
it gives the same netlist as on 43c531f. Runs on the commits in between
gave -9 ps (7051d91), -32 ps (59c41d2), +32 ps (77cb3ac) and -65 ps
(b694bbd), so the step came with the class order's correction formed from
registers. On those commits the grant's valid bit reached every queue of
an input through a buffer tree, and each queue formed its pop and push from
it ahead of its head, second, count and age updates. With the won grant
selecting last (d6a7909) the total negative slack with estimated wires fell
from -134.8 ns to -60.1 ns. The middle element still misses 2.5 ns by 7 ps
by the layout estimate. Its latest path is a crossing in the grant cycle,
where the grant selects among eight inputs for each of the 256 data bits
of a crossbar output.

The element at the pooling build's parameters gave these figures (``make
synth SYNTH_TOP=csw_fab_elem SYNTH_PARAMS="..."``, three threads):

.. list-table::
   :header-rows: 1

   * - Element, ``SYNTH_PARAMS``
     - RTL
     - Cells
     - Slack by the layout estimate
     - Slack with estimated wires
   * - middle, ``NUM_DEST=32 BUF_DEPTH=48 OUT_DEPTH=48 OUT_REQ_KEEP=10
       OUT_QUEUE_CAP=12 OUT_OUTPUT_CAP=20``
     - 90c94bc, before the waiting classes
     - 385,470
     - +99 ps
     - -76 ps
   * - the same
     - 43c531f
     - 385,707
     - +92 ps (from a cap's open flag into its charge register)
     - -75 ps
   * - the same
     - d6a7909
     - 385,557
     - +120 ps (the same path)
     - -127 ps
   * - output, ``BUF_DEPTH=48``
     - 43c531f
     - 168,087
     - -88 ps (from an input register into a queue's count)
     - -490 ps
   * - the same
     - d6a7909
     - 165,139
     - -59 ps (from an input register into the crossbar's data registers)
     - -447 ps

With its caps the middle element meets the clock, and the waiting classes
cost it 7 ps against the run before them, which is within the spread of
the runs. The output element at its own parameters misses the clock on
both RTLs.

Stage one and the path choice
-----------------------------

``csw_fab_first`` is the allocator and crossbar of one input element. Its
requests are the ingress queue heads of its eight ports, one per (class,
egress port), and its outputs are the eight paths.

Each input first picks one head per class, among the heads that have at
least one path open to them, and the pick is registered. A pick stays on its
head until the head is granted or has no path open, or until an aged head
appears while the picked one is not aged. The next pick is round robin from
the egress port after the current one, with aged heads first, and takes
effect in the cycle after a grant. A head that arrives at an empty input is
therefore offered one cycle after it could first be picked. The picked head then
requests paths:

* An unpinned head requests every unfenced path that holds at least 16 free
  flits of credit. If no unfenced path is above the threshold, it requests
  every unfenced path. The credit count, which takes a grant a cycle after
  it is made, and the resulting set of paths are registered to keep them
  out of the grant path, so the set is three cycles old. The fence bits
  mask it again in the current cycle. An aged unpinned head requests every
  unfenced path (section Reservations in stage one).
* A head with ``alloc_req_t.pinned`` set requests only ``alloc_req_t.path``,
  and waits while that path's middle element is fenced.
* A path is open to a head when it is not fenced (from the fence register
  registered in stage one), the head's queue and its port's queues in the
  middle element are below their caps (section Queue caps), the head's VC,
  or any VC of its class for an unordered head, has room for its message on
  that path, and the path is not busy with a longer message.

So a pinned head whose path is fenced or at its cap has no path open, leaves
the pick, and the next head of its class is picked, and the port's other
queues keep moving while it waits. The allocation then follows
``csw_alloc``, with the same request and grant stages (``csw_alloc_match``): each input offers one path,
round robin over the paths it may take with its aged pairs first, and each
path grants aged heads first and then the classes in its own order of the
class weights, as an allocator output does (``allocator.rst``, Class order).
An input whose heads of several classes can take a path offers the class
that comes first in that path's order, and among aged heads it offers data
and response in turn, the response after each data grant and the data after
each response grant. A fixed order would let a port with a standing data
backlog hold its responses back for as long as the backlog lasts. The
``protected_pool`` test showed this in the 16-port multistage build: its
home sends completions and data completions at the full link rate, a data
message was eligible in every grant cycle, and single-flit completions
waited in the home's ingress queues for more than 200 cycles. Because each input's round-robin pointer
moves only when its offer is granted, the inputs spread over the paths
instead of all choosing the one with the most credit. The grant names the
egress port in ``alloc_gnt_t.port`` and the path in ``alloc_gnt_t.path``,
which the ordering tracker records for a pinned domain. A pinned head whose
path is fenced waits until its domain has no message left in the fabric, the
tracker drops the pin, and the head then chooses afresh.

The grant leaves the stage from registers (``gnt_o``), a cycle after the
cycle in which it was decided, as the flat allocator's grant does with
``GNT_REG`` (``allocator.rst``, The grant). The ingress pops the head only
when the grant arrives, so in the cycle after a grant the stage still sees
the granted head among its requests. In that cycle it takes the queue's
second message in its place (``alloc_req_t.next_*``) in the offer of the
picked head, and it treats the granted head as neither aged nor waiting for
the reservations. Nothing more is needed. The pick stage, which chooses
the queue for the next cycle, still sees the granted head, but the pick
register decides only which queue is offered, and every offer is formed
again from the requests of its own cycle. So a head picked before its grant
was decided is seen two cycles later only as the queue's new head. Keeping
the pick blind to the grant register also keeps the pop off the pick's
arbiters, which are on the longest path of the stage. At worst a class
offers an empty queue for a cycle after its last message was granted, or
the aged flag of a granted head draws the pick for a cycle.

A second has not waited at the head, so it is not aged. A second of an
ordered domain needs its pin as well. The ingress offers the pin of the
second's domain (``next_pinned``, ``next_path``) and whether the second
belongs to the head's own domain (``next_same``). The ordering tracker
counts the head's grant only when it arrives, so a second of the head's own
domain is pinned here to the path of the head's grant. A queue of
single-flit messages is therefore granted in every cycle, as before the
grant was registered.

The grant is fast under the flat allocator's rule: neither the input nor the
granted path was granted or busy in the cycle before the decision. The
ingress may then send the head flit that it read ahead in the cycle the
grant arrives, and otherwise sends it in the cycle after. The stage-one
crossbar steers a header by the path of the grant register when that grant
is fast, and otherwise by the path of the grant that arrived in the cycle
before. A grant that is not fast follows another grant of its input by at
least a cycle, so the two cannot be confused. The rest of the message
follows its header's path, which each input keeps in a register.

For example, a stream of single-flit requests of one queue is decided in
cycles 10, 11, 12 and so on. The grant of cycle 10 reaches the ingress in
cycle 11 and is fast, so its header crosses the stage-one crossbar in cycle
11. In cycle 11 the stage offers the queue's second message and grants it.
That grant is not fast, because the input was granted in cycle 10, so its
header crosses in cycle 13, and the later messages follow one per cycle.

The pick over up to 32 egress ports would make the grant path of stage one
much longer than that of an element, so it works a cycle ahead, as above.
We keep everything that only follows from the grant off the grant path: the
fence bits are registered inside ``csw_fab_first``, the owed-flit counts take
the grant a cycle late from registers, and the room flags of each path are formed for every input from its pair's class, VC and
length while the grant stage works, so the grant only selects one of them. The
credits of each path are registered where they enter the stage, and the cap
and owed counts work from that register, so they see a freed flit a cycle
after the room flags do, which only keeps a cap or the threshold closed a
cycle longer.
The synthesis run ``make synth SYNTH_TOP=csw_fab_first`` (slow corner, 2.5
ns) gives every input 500 ps of input delay. In the build every field of
``req_i`` comes from an ingress register (section Borders). The table
below was measured while ``aged`` and the pins were still formed in the
ingress in the same cycle.

==========================================  ==============  ===============
RTL                                         Worst slack     Worst path
==========================================  ==============  ===============
pick in the grant cycle, before queue caps  -243 ps         room flags
pick in the grant cycle, with queue caps    -331 ps         room flags
registered pick (this RTL)                  -106 ps         pick register
registered current and next pick            -170 ps         pick register
==========================================  ==============  ===============

The worst path of this RTL runs from ``req_i`` through the request and grant
stages to the pick registers of the granted input. The tool's layout estimate
meets the clock by 29 ps with it. The variant that keeps the current and the
next pick in registers, and lets the grant choose between them a cycle later,
meets the estimate by 54 ps but has the worse slack (its worst path is the
pick itself) and 1,280 more registers, so we kept the simpler one.

With the pooling build's buffer parameters and the queue caps, ``make synth
SYNTH_TOP=csw_fab_first SYNTH_PARAMS="BUF_DEPTH=48 REQ_KEEP=10"`` gives
178,500 cells (13,716 registers). It meets the clock by 59 ps by the layout
estimate, whose latest path runs from ``req_i`` to ``gnt_o``, and misses by
133 ps with estimated wires on a path from ``req_i`` to ``gnt_o``, which
before repair runs through a weak inverter that drives 26 inputs. Without
the reservations described below the same run gave 160,160 cells, +53
ps and -23 ps. A first version of the reservations that looked at the heads
of all four classes gave 190,216 cells, -11 ps and -49 ps, so the snoop and
response classes, which cannot be pinned, were left out at first. The
reservations of every aged head, pinned or not (section Reservations in
stage one), with the path credits registered where they enter, and with the
busy and hold masks applied after the select of each input's picked heads
rather than to every head, give 192,593 cells (13,788 registers), +62 ps by
the layout estimate, whose latest path runs from a path's open flag to
``gnt_o``, and +91 ps with estimated wires, from ``req_i`` to ``gnt_o``. The
same RTL with the masks still on every head gave 194,502 cells, +47 ps and
-47 ps, its worst path with estimated wires running from a reservation
register through the hold mask to ``gnt_o``.

The registered grant moves the end of the grant path from ``gnt_o`` into the
grant registers, and adds the choice of the second message after the select
of each picked head. The same command on that RTL gave 209,404 cells
(13,900 registers) and +22 ps by the layout estimate, whose latest path runs
from a path's open flag into a room flag. With estimated wires it missed by
161 ps, on a path from ``req_i`` through the select of a picked head and
the request and grant stages into the pick registers, with a total negative
slack of 31 ns. The RTL just before the registered grant, synthesized again
in the same session, gave 193,251 cells, +42 ps and +46 ps. A first version
that also kept the popped head out of the pick's arbiters gave 206,288
cells, +1 ps and -186 ps, so we left the pick as it was.

With the aged classes of each pair in turns the same command gives 215,017
cells (15,052 registers), +4 ps by the layout estimate and -168 ps with
estimated wires, against 213,825 cells, +2 ps and -111 ps for the RTL before
them, synthesized in the same session. The latest path by the layout
estimate runs from a path's open flag into a room flag in both.

With the class shares of the queue caps (section Queue caps) the same
command gives 280,078 cells (15,672 registers), -39 ps by the layout
estimate and -219 ps with estimated wires, against 237,838 cells (15,516
registers), -82 ps and -233 ps for the RTL before them (commit d9d5c34),
synthesized in the same session. Both miss on the class order of a path's
deficit round robin (``csw_alloc_credit``), by the layout estimate from
``class_weight_i`` or ``req_i`` into a deficit flag. The 156 registers are
the share table, and most of the 42,240 cells are the selects of a share
for each of the 1,024 queues of the eight paths. One ``csw_fab_cap`` of the
stage, ``make synth SYNTH_TOP=csw_fab_cap SYNTH_PARAMS="DEPTH=48
NUM_OUT=32"``, has 10,313 cells and +492 ps by the layout estimate, against
5,317 cells and +544 ps before, and ``csw_fab_share`` alone 887 cells and
+783 ps.

On the RTL of commit 43c531f, where the class order is corrected for the
current grant from registers and the waiting classes count in the shares,
the same command gives 271,123 cells (15,816 registers), +7 ps by the layout
estimate and -136 ps with estimated wires. The latest paths run from a
path's open flag (layout estimate) and from a registered credit (estimated
wires) into a room flag, and the worst endpoint of the class order has
-76 ps with estimated wires, on a path from ``req_i`` into a deficit flag.

With aged grants charged by their own rule (Switch allocator and flat
crossbar, Class order), the same command gives 271,712 cells (15,856
registers), +12 ps by the layout estimate and -234 ps with estimated wires
(-7.7 ns in total) on the RTL of commit 6ab61f0, against 271,123 cells,
+7 ps and -136 ps (-35.8 ns) for the RTL before the aged charge. The latest
path by the layout estimate runs from a room flag into the order register
of another path, and the latest with estimated wires from a registered
credit into a room flag. With the grant's level selecting beside its class
(commit 4ff3b71) it gave 270,397 cells, +1 ps and -134 ps (-10.3 ns).

Reservations in stage one
~~~~~~~~~~~~~~~~~~~~~~~~~

An aged head can be kept from ever being offered when its input and its
paths are busy in turn, as in the flat allocator (``allocator.rst``,
Reservations). Take input 0 of an input element with an aged ordered
request pinned to path 2, while inputs 1 and 2 keep path 2 busy with 5-flit
messages and input 0 streams 5-flit messages on another path, with its
grants one cycle after those of path 2. A head is picked only in a cycle
after one in which one of its paths was free, so the request is never
offered in a cycle in which input 0 is free, and it would wait as long as
input 0's stream lasts.

An unpinned head fares no better when every path it has room on is busy
whenever its input is free. Take an unordered request of input 0 for
egress 8, which holds its requests, so that the request queue for egress 8
behind path 3 is at its cap. Input 0 streams 5-flit messages on path 3, and
inputs 1 to 7 stream 5-flit messages on the seven other paths, all granted
two or three cycles after input 0. Input 0 is free in the cycle of its own
grant and the one before, and in both the other paths are busy, so the
request is never offered.

Stage one therefore gives its aged (input, path) pairs the allocator's
reservations, with the same rules and the same logic
(``csw_alloc_reserve``). An aged head may take every unfenced path, whatever
its credit, unless it is pinned, when it may take its pinned path only. A
pair is waiting when its input holds an aged head that may take the path and
either one such head has room there or the path is busy. An aged unpinned
head counts only the paths on which its queue and its port's queues are
below their caps, busy or not. Otherwise an input whose aged head could go
nowhere, such as a request for an egress port that takes none, would reserve
one busy path after another and hold its other traffic to that path. An
input that holds no reservation picks its first waiting pair at or after its
reservation pointer and reserves it unless it is granted in that cycle. From
the next cycle the input's heads see only the reserved path, and the
reserved path is open only to the inputs that hold a reservation on it. The
hold masks the paths of each head before the pick, so the pick of a
reserving input moves to a head that can take its reserved path, aged heads
first. A reservation ends when its pair is granted, when the input holds no
aged head for the path any more, or in a cycle in which input and path are
both free and no aged head has room on the path. An unpinned head that lacks
room on its reserved path therefore lets go, and the pointer, which has
moved past that path, reserves one of the head's other paths next.

The bound follows the allocator's, with one more cycle per grant of the
path. A head is picked only from the cycle after one of its paths was free,
so every grant of a reserved path is followed by at most 4 busy cycles and
one cycle in which nobody offers to it. A reservation made in cycle s
therefore ends by cycle ``s + 6 * NUM_IN + 4``, and a step of the
reservation pointer takes at most ``6 * (NUM_IN + 1)`` cycles. With 8 inputs
and 8 paths, a pair that holds an aged head, and has room for one in every
cycle in which its path is free, is granted within ``8 * 6 * 9`` = 432
cycles. A pair whose aged heads lack room while its path is free, or that
holds no aged head for a cycle, starts the count again, and for an unpinned
head so does a cycle in which the path is at one of its caps. Room here means the
path is not fenced, a VC of the head's class (the head's own VC if it is
ordered) has credit in the middle element's buffer, and the head's queue and
its egress port's queues there are below their caps.

For a single aged head of an input, pinned or not, the pair bound is the
head's bound: it is granted within 432 cycles of turning aged if it has room
on its path, or for an unpinned head on one of the unfenced paths, in every
cycle in which that path is free. When several aged heads of one input may
take the same path, the bound holds for the pair, so one of them is granted
within it. The aged classes of a pair take turns as in ``csw_alloc``
(``allocator.rst``, Pair class and level): each (input, path) pair keeps the
class of its last aged grant and offers the first aged class after it. An
aged head that is the only aged head of its class at its rx port, and has
room on a path in every cycle in which that path is free, is therefore
granted within ``4 * 432`` = 1,728 cycles of turning aged, since the pair is
granted within 432 cycles of each grant and the head's class comes at the
latest on its fourth grant. Several aged heads of one class at one rx port
take turns in the pick (section Stage one and the path choice), and for
them no bound per head is given.

The grant register leaves the bound as it is. Reservations, busy windows and
the pick all work on the cycles in which grants are decided, and the
granted head, which the stage still sees in the next cycle, is neither aged
nor waiting there, so it makes no reservation. The bound of 432 cycles
counts to the cycle the grant is decided, and the grant reaches the ingress
one cycle later.

The reservation state is registered, and the grant sees it only through the
hold mask of each (input, path) pair, which is formed from registers. The
waiting and room terms now cover the heads of all four classes, where they
covered only the pinned requests and data before.

The bound is checked in every top-level test: ``csw_fab_first_wait_props``
counts the cycles each pair waits, with the stage's own waiting and room
terms, and fails the test at 432. The unit tests ``fab16_busy`` (pinned
heads) and ``fab16_unpinned`` (the unpinned example above, at six start
offsets of input 0's stream) check it from the ports.

Fencing
-------

The fence register has one bit per middle element, as in the extra-stage
network of "Research on novel multistage interconnection networks" (its
part on the extra-stage network and fault tolerance), where one extra stage
gives every pair more than one path and survives one faulty element. Setting
bit m takes middle element m out of service: two cycles after the write, no
stage-one allocator grants a message onto a path through it. Messages already
granted, partly sent, or inside the element finish normally, so no flit is
lost or sent twice, and because the other paths never carry a pinned domain's
messages until its pin drops, order within a domain holds. Fencing one of
four middle elements leaves six of the eight paths of every pair, and one of
two leaves four. Clearing the bit puts the element back into service from the
next grant.

The empty bit of element m is set when the element holds no flit, nothing is
being read inside it or sits in its output registers, and every stage-one
path into it has all its credits back (every flit ever sent toward it has
left its buffers). The idle flag of each stage-one path is a register, and
so is the bit, so the bit shows the paths as they were two cycles before and
the element as it was the cycle before. In the first cycle of a new fence
(the first cycle in which ``fence_i`` is set) stage one can still grant a
message onto the element's paths, and the bit counts that grant only from
the third cycle, so the bit is cleared in the first two cycles. A read of
``FENCE_EMPTY`` whose setup cycle follows the write of ``FENCE`` therefore
never sees it set while such a message is on its way. It can also be set
while the element is in service and idle, and in a fenced element it stays
set until the fence is cleared.

The empty bit rises within 528 cycles of the end of the write that sets the
fence, provided that every output link of the fenced element has downstream
room for each flit it offers and the downstream queue of that flit is below
its caps. The bound covers a whole buffer of 8 inputs of
up to 64 flits (512 cycles at one flit per cycle, more than the buffers of
the previous section hold) plus 16 cycles for
the fence to take effect, the last granted messages to arrive, their
credits to return and the status register. The element sends at least one
flit in every cycle in which it holds one and its downstream has room,
because some input always offers an eligible head and its output grants. When
the output elements are slowed by their egress ports (tx credit or other
traffic for the same output), each cycle in which no flit of the element can
leave for want of downstream room, or because its downstream queue is at a
cap, adds one cycle to the bound. A queue held at its cap by a slow egress
port can add many: 13 request flits for a port that takes one flit in every
hundred cycles hold the element for about 1,300.

Without that condition there is no bound. A flit inside the fenced element
has exactly one way out, the link to the output element of its egress port.
So an egress whose partner returns no credit holds the fenced element's
flits for that egress for as long as the stall lasts. Flits for the other
egress ports wait in their own queues, and the caps leave them room on the
link, so they still leave, but the element is not empty until the stall
ends. Moving such a flit to another path would break the order
of its domain or send it twice, so the design does not try. Software that
waits for the empty bit should allow for stalled links, or check their
credits.

Registers
~~~~~~~~~

The fence registers exist in multistage builds only, and their addresses are
unmapped in flat builds.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x340
     - ``FENCE``
     - RW
     - 0
     - bit m fences middle element m, m = 0 to E - 1; higher bits read 0
   * - 0x344
     - ``FENCE_EMPTY``
     - RO
     - one bit per element
     - bit m set while middle element m is empty; higher bits read 0

Borders
-------

Every signal that crosses between the ingresses, the stages and the egresses
should leave a register on one side and meet at most a short decode on the
other, because each of these borders is a wire across the die. The table
gives what holds in this RTL.

.. list-table::
   :header-rows: 1

   * - Signal
     - Sent from
     - Received by
     - Holds
   * - ``alloc_req_i``
     - ingress queue head and second registers (every field, the pins and
       paths of head and second among them, leaves a register written from
       the next state)
     - stage-one pick, request and grant stages, ending in the grant
       register
     - partly: the stage allocates on it in the same cycle, but the path
       ends in the stage's own registers and crosses the border once
   * - ``alloc_gnt_o``
     - stage-one grant register
     - ingress queues and read: the decode of the granted queue, the select
       of its head slot and the choice between the read-ahead flit and a
       read
     - yes
   * - ``in_meta_i``, ``in_data_i`` (stage one)
     - ingress read register or RAM, and for a fast grant the meta that the
       ingress forms from ``alloc_gnt_o``
     - the stage-one crossbar select, with the header's path from the grant
       register, and its output register
     - yes, but a fast header's meta comes from the stage's grant register
       through the ingress's decode, as in the flat fabric
   * - stage-one paths into middle elements, middle into output elements
     - element output registers
     - element input, which can offer and grant an arriving message in its
       arrival cycle (section Timing of the element)
     - no
   * - ``crd_o`` of a middle element
     - element register
     - stage one: a register for the cap and owed counts, and the room
       flags' own register
     - yes
   * - ``crd_o`` of an output element
     - element register
     - middle element's output credits
     - not changed here (inside the element)
   * - ``out_meta_o``, ``out_data_o`` into the egress
     - output element register
     - egress flit input, where the flit's class, VC, head bit and length
       select one bypass flag formed from egress registers and steer the tx
       register's muxes and the buffer write (``doc/egress.rst``)
     - yes
   * - ``AGE_LIMIT`` and the timer tick
     - register block and timer
     - one register copy per middle and output element, then one per element
       input
     - yes
   * - ``FENCE``
     - register block
     - a register in ``csw_fab`` and one in each stage-one element
     - yes

A register after ``alloc_req_i`` would add a cycle to the zero-load path,
which has none to spare (section Latency), so the stage still allocates on
the offer in the cycle it arrives. Every field of the offer leaves an
ingress register, so the path crosses the border once and ends in the
stage's grant register. The grant register did not cost a cycle, because the
ingress reads the head flit ahead and a fast grant sends it in the cycle the
grant arrives. The egress takes an arriving flit to tx only through a flag
that it formed from its own registers in the cycle before, so the last
border costs no cycle either.

Latency
-------

The zero-load path of a single-flit message, counted from rx to tx:

==============================================  =====
Step                                            Cycles
==============================================  =====
rx capture and credit check                     1
decode, route                                   1
stage-one pick                                  1
stage-one allocation into the grant register    1
grant, read-ahead flit into stage-one crossbar  1
middle element                                  2
output element                                  2
egress to tx register                           1
Total                                           10
==============================================  =====

The requirement is at most 10 cycles in the pooling build. The grant
register takes the cycle in which the ingress used to read the head flit:
the ingress reads it ahead while the head waits for its pick, and the grant
arrives fast at zero load. The border registers of section Borders (the
copies of the age limit and the tick, the registered path credits and idle
flags of stage one) are off this path. A register after ``alloc_req_i``
would put one more cycle on it, so it would need a cycle taken out
elsewhere first.

Measured figures
----------------

The pooling and ``ms16`` rows come from ``make top-test TEST=<test>
BUILD=pooling`` and ``BUILD=ms16`` on the seeds of the test list (31, 32, 44
and 46), on the RTL of this document with the registered element inputs
and output credits.
The ``max32`` rows come from ``make top-test BUILD=max32 TEST=<test>`` on
the seeds of the test list, with the element buffers of this document but
before the queue caps, the registered pick and the queues per egress port,
and have not been run again.
The pooling build is 32 ports, two VCs per class and 256-bit flits, the
32-port corner (``max32``) four VCs per class and 512-bit flits, and ``ms16``
16 ports with one VC per class.

.. list-table::
   :header-rows: 1

   * - Figure
     - Test
     - Build
     - Measured
     - Target
   * - zero-load latency, single-flit request
     - ``perf_latency``
     - pooling
     - 10 cycles
     - at most 10
   * - zero-load latency, single-flit request
     - ``perf_latency``
     - ms16
     - 10 cycles
     - none set
   * - zero-load latency, single-flit request
     - ``perf_latency``
     - max32
     - 9 cycles (before the registered pick)
     - none set
   * - uniform random traffic at saturation, all classes
     - ``perf_throughput``
     - pooling
     - 83.2%
     - at least 80%
   * - uniform random traffic at saturation, all classes
     - ``perf_throughput``
     - max32
     - 84.9%
     - at least 80%
   * - uniform random traffic at saturation, all classes
     - ``perf_throughput``
     - ms16
     - 84.7%
     - none set
   * - the same with middle element 0 fenced, against unfenced
     - ``perf_fenced``
     - pooling
     - 80.0% (66.2% against 82.8%)
     - at least 70%
   * - the same with middle element 0 fenced, against unfenced
     - ``perf_fenced``
     - ms16
     - 55.8% (46.9% against 84.1%)
     - none set
   * - fewest request flits per cycle on another tx, over 2,000 cycles,
       while one port takes no request
     - ``fab_blocked_home``
     - pooling
     - 0.68
     - at least 0.4
   * - the same
     - ``fab_blocked_home``
     - ms16
     - 0.72
     - at least 0.4

The reservations of every aged head (section Reservations in stage one) and
the registered path credits of stage one were measured with ``make top-test
TEST=<test> BUILD=<build> SEED=<seed>`` on the seeds of the test list, the
32-port corner as ``max32f16`` (its fabric with the 16K-entry filter of the
CI runs). The same ``perf_throughput`` runs on the RTL before these changes
gave 83.8% in the pooling build and 83.8% in ``max32f16``.

.. list-table::
   :header-rows: 1

   * - Test (seed)
     - pooling
     - ms16
     - max32f16
   * - ``perf_latency`` (31)
     - 10 cycles
     - 10 cycles
     - 10 cycles
   * - ``perf_throughput`` (32)
     - 82.9%
     - 85.4%
     - 84.5%
   * - ``perf_fenced`` (44)
     - 80.6% (66.9% against 83.0%)
     - 55.7% (46.9% against 84.2%)
     - 79.7% (66.9% against 83.9%)
   * - ``fab_blocked_home`` (46)
     - 0.69
     - 0.72
     - 0.69
   * - ``fab_blocked_deep`` (47), over 500 cycles
     - 0.60
     - 0.65
     - not run

The registered grant of stage one (section Stage one and the path choice)
was measured with the same commands, ``make top-test TEST=<test>
BUILD=<build> SEED=<seed>`` on the seeds of the test list, against the RTL
just before it. The single-queue streams of ``voq_stream`` now leave a
one-cycle gap after their first message, whose grant is fast while the
next one is not, as in the flat fabric.

.. list-table::
   :header-rows: 1

   * - Test (seed)
     - Build
     - Before
     - Registered grant
   * - ``perf_latency`` (31)
     - pooling
     - 10 cycles
     - 10 cycles
   * - ``perf_throughput`` (32)
     - pooling
     - 82.9%
     - 83.4%
   * - ``perf_fenced`` (44)
     - pooling
     - 80.7% (66.6% against 82.4%)
     - 79.8% (65.9% against 82.6%)
   * - ``voq_stream`` (50), messages per cycle of each of its three streams
     - pooling
     - 1.00
     - 0.99
   * - ``voq_stream`` (50), the same
     - ms16
     - 1.00
     - 0.99
   * - ``fab_blocked_home`` (46)
     - ms16
     - 0.72
     - 0.70

The same runs gave 10 cycles, 83.7% and 55.9% (46.6% against 83.4%) for
``perf_latency``, ``perf_throughput`` and ``perf_fenced`` in ``ms16``, and
0.64 for ``fab_blocked_deep`` there, and 0.67 for ``fab_blocked_home`` in
the pooling build, which were not run on the RTL before it. The 32-port corner was not run with the registered grant.

The class shares of the queue caps and the element tick were measured with
``make top-test TEST=<test> BUILD=<build> SEED=<seed>`` on the seeds of the
test list, on commit 044ee19.

.. list-table::
   :header-rows: 1

   * - Test (seed)
     - pooling
     - ms16
   * - ``perf_latency`` (31)
     - 10 cycles
     - 10 cycles
   * - ``perf_throughput`` (32)
     - 82.2%
     - 81.4%
   * - ``perf_fenced`` (44)
     - 79.6% (65.7% against 82.5%)
     - 56.2% (45.7% against 81.4%)
   * - ``fab_blocked_home`` (46)
     - 0.67
     - 0.70
   * - ``fab_blocked_deep`` (47), over 500 cycles
     - 0.63
     - 0.65
   * - ``egr_class_weights`` (97), largest distance from a weighted share
     - 0.1 points
     - 0.1 points

``make unit-test UNIT=fab`` runs ``fab16_weights``, whose 15 cases of the
16-port fabric (12 fixed and 3 drawn) come within 0.2 points of their
weighted shares.

With the waiting flags of the queue caps (section Queue caps) ``make
top-test TEST=<test> BUILD=<build> SEED=<seed>`` gave, on commit 85d139a,
81.9% for ``perf_throughput`` (32) in the pooling build and 81.8% in
``ms16``, 79.7% (65.7% against 82.4%) and 55.6% (45.7% against 82.2%) for
``perf_fenced`` (44), and 0.68 and 0.72 for ``fab_blocked_home`` (46).
``class_weights_random`` came within 0.3 points of every weighted share on
seeds 1 and 2 in the pooling build, and passed on seeds 1 to 4 in ``ms16``.
The 32-port fabric testbench (``fab32_weights``) comes within 0.3 points in
each of its six cases (five fixed and one drawn).

With one of four middle elements fenced, six of the eight paths out of each
input element remain, so the first stage can carry at most 75% of port
bandwidth. The fenced figure is close to that limit.

Checks
------

The elements and stage one carry concurrent assertions: one input per
output of each crossbar, whole messages header first on every output link,
a free slot for every arriving flit, a grant only after the last flit of the
previous message has been read, no grant onto a fenced path, a pinned head
granted only its own path, an ordered head only its own VC, no credit
returned that was not owed, a stage tag that agrees with the egress port of
its header, and every flit leaving stage three on the egress port it names.
A fenced element that is empty stays empty.
