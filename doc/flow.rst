Build and check flow
====================

Every check runs from the repository root through ``make``, and every build
product lands in ``build/``, which git ignores. The commands of the team's
synthesis, layout, simulation and equivalence tools are kept in ``tools/``,
and ``tools/README.rst`` says which tool runs each step and gives the
versions.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Output
   * - ``make lint``
     - Verilator (``--lint-only -Wall``) and slang on each build that
       elaborates
     - ``build/lint/``
   * - ``make elab``
     - the synthesis tool reads the whole design and refuses latches,
       combinational loops and undriven or multiply driven nets
     - ``build/elab/``
   * - ``make test``
     - ``unit-test``, ``dv-test``, ``dv-coh`` and ``coverage`` side by side,
       with the CI subsets and one closing count
     - ``build/test/``
   * - ``make unit-test``, ``make dv-test``, ``make dv-coh``
     - one part of ``make test`` alone: the unit tests, the top-level list
       without the coherence tests, and the coherence and filter-rate tests
       (Tests, below)
     - ``build/unit/``, ``build/dv/team/``, ``build/dv/team-coh/``
   * - ``make dv-test-full``
     - every test of the top-level list in every build, which a release
       must pass
     - ``build/dv/team-full/``
   * - ``make dv-perf``
     - the ``perf_`` tests of the list in every build but the 32-port
       corner, one figure a line
     - ``build/dv/team/perf/``
   * - ``make top-test``
     - one top-level test in the simulator, for example ``make top-test
       TEST=random SEED=16 BUILD=min8``
     - the terminal
   * - ``make coverage``
     - line, branch and cover-point coverage from the Verilator build of
       MIN8 and three unit testbenches (``dv/README.rst``, Coverage)
     - ``build/cov/``
   * - ``make dv-build``, ``make dv-verilator-smoke``
     - Verilator builds of the top-level testbench, and ``smoke`` in the
       Verilator build of MIN8
     - ``build/dv/<build>/``
   * - ``make unit-test-verilator``
     - the unit tests in Verilator builds
     - ``build/unit/``
   * - ``make formal``, ``make formal-full``
     - SymbiYosys proofs of units at small sizes (``dv/formal/README.rst``);
       ``formal-full`` adds the proofs that take too long for CI
     - ``build/formal/``
   * - ``make formal-full``
     - the proofs of ``make formal`` and those over its CPU budget
       (``FORMAL_SLOW_PROOFS``), outside CI
     - ``build/formal/``
   * - ``make compile``
     - the simulator compiles the RTL of each lint build
     - ``build/compile/``
   * - ``make synth``
     - full-size synthesis of ``csw_coherent`` and ``csw_pooling`` at the
       slow corner
     - ``build/synth/``, ``build/synth-csw_pooling/``
   * - ``make model``
     - the Murphi protocol models
     - set by ``model/model.mk``
   * - ``make pnr``, ``make gate-synth``, ``make gate-test``
     - layout of units, and the gate-level run (sections below)
     - ``build/pnr/`` and the gate-level folder
   * - ``make mutants``
     - every row of the mutant table, and the proofs of its equivalent rows
     - ``build/mutants/``
   * - ``make dv-seeds``
     - top-level tests over a range of seeds in the simulator, or in the
       Verilator builds with ``DV_SIM=verilator``, outside CI, with the
       failing seeds per test and build (``dv/README.rst``, Running)
     - ``build/dv/seeds/``, ``build/dv/seeds-verilator/``
   * - ``make check-tools``
     - fails when a tool that the targets call is not on ``PATH``
     -
   * - ``make clean``
     - removes ``build/``
     -

Each build of lint, elab and compile also has a target of its own (for
example ``make lint-slang-min8``, ``make elab-pooling`` or ``make
compile-coherent``), and each unit of the layout has ``make pnr-<module>``.

The test, coverage, proof, model and layout targets come from make
fragments (``dv/dv.mk``, ``dv/cov.mk``, ``dv/unit/unit.mk``,
``dv/formal/formal.mk``, ``model/model.mk`` and ``syn/syn.mk``). When
``dv/dv.mk``, ``dv/unit/unit.mk`` or ``model/model.mk`` is missing,
``dv-build``, ``dv-test``, ``dv-perf``, ``unit-test`` and ``model`` fail and
name the file.

Builds
------

Lint and elab run on four builds.

.. list-table::
   :header-rows: 1

   * - Build
     - Top
     - Ports
     - VCs per class
     - Flit
     - Fabric
     - Filter entries
   * - coherent
     - ``csw_coherent``
     - 16
     - 2
     - 512
     - flat
     - 128K
   * - MIN8
     - ``csw_top``
     - 8
     - 1
     - 256
     - flat
     - 16K
   * - MAX32
     - ``csw_top``
     - 32
     - 4
     - 512
     - multistage
     - 512K
   * - pooling
     - ``csw_pooling``
     - 32
     - 2
     - 256
     - multistage
     - none

Verilator's ``-Wall`` pass over MAX32 took 14 minutes here
(``make lint-verilator-max32``, flat fabric), more than the whole CI budget,
so ``make lint`` lints MAX32 with slang alone. MIN8 took about 4 CPU
minutes, and the coverage part builds MIN8 in Verilator anyway, so it gets
slang alone too. The shipped builds get both linters, and ``make
lint-verilator-min8`` and ``make lint-verilator-max32`` still run the
corners' Verilator pass. ``make lint LINT_POOLING=0`` leaves the pooling
build out of a quick local lint and says so.

Lint waivers are kept in ``lint/waivers.vlt``, one rule to a line and each
with its reason. Slang runs with its default warnings, and any warning fails.

Tests
-----

``make test`` runs four parts side by side and prints each part's log once
all have ended:

* ``unit-test``, the unit testbenches in the team simulator, each
  testbench's tests as one batch that builds it once. Under ``make test``
  it leaves out the unit tests that the coverage part runs (``UNIT_SKIP``);
  alone, it runs them all;
* ``dv-test``, the top-level test list in the simulator, in coherent,
  pooling, the 32-port corner with a 16K-entry filter and 16 ports with the
  multistage fabric, with the subsets given under CI below (run alone, it
  also takes MIN8);
* ``dv-coh``, the coherence tests in coherent and in the 32-port corner
  with its 512K-entry filter (alone, also MIN8);
* ``coverage``, which builds the top-level testbench in Verilator for MIN8
  with its filter and runs that build's whole list there, coherence tests
  included, and runs the fabric element, whole-fabric and slice core unit
  testbenches in Verilator builds of their own.

Each part must end with a line such as ``12 passed, 0 failed`` and must exit
non-zero only when a test outside its known-issues list fails. ``make test``
then prints the sum as its last line. It fails when a part fails, prints no
count, or counts no test at all.

The top-level builds of the tests are these:

.. list-table::
   :header-rows: 1

   * - Build
     - Ports
     - VCs per class
     - Flit
     - Fabric
     - Filter entries
     - Use
   * - ``coherent``
     - 16
     - 2
     - 512
     - flat
     - 128K
     - shipped build
   * - ``pooling``
     - 32
     - 2
     - 256
     - multistage
     - none
     - shipped build
   * - ``min8``
     - 8
     - 1
     - 256
     - flat
     - 16K
     - corner of the requirements
   * - ``max32``
     - 32
     - 4
     - 512
     - multistage
     - 512K
     - corner of the requirements
   * - ``ms16``
     - 16
     - 1
     - 512
     - multistage
     - none
     - the multistage fabric at its smaller size
   * - ``max32f16``
     - 32
     - 4
     - 512
     - multistage
     - 16K
     - the 32-port corner for CI runs that do not test the filter

``max32f16`` takes the lines of the test list that name ``max32``, and
``make dv-test-full`` does not run it. The 512K-entry filter of ``max32``
sweeps its arrays for about 4,100 cycles after every reset, and the
testbench waits for the sweep, so a run there costs about twice as much
(``multiflit``: about 150 CPU seconds in ``max32`` in an earlier CI run, 68
in ``max32f16`` by ``make top-test TEST=multiflit SEED=14
BUILD=max32f16``).

Synthesis
---------

``make synth`` maps both shipped builds onto the ASAP7 slow-corner (SS, RVT)
libraries, with the RAM macros of ``syn/macros.mk`` as library cells, at the
2.5 ns clock of ``syn/csw.sdc``. It builds ``csw_coherent`` into
``build/synth/`` and then ``csw_pooling`` into ``build/synth-csw_pooling/``,
one after the other, because each needs several gigabytes. The libraries
come from the ASAP7 platform of OpenROAD-flow-scripts, so ``FLOW_HOME`` must
point at it. The target is not part of CI.

Each folder gets the reports listed in ``tools/README.rst`` and a
``figures.rpt`` with the cell count, the two setup slacks described below
and the peak memory. ``make synth`` ends with one line of figures per build.
It fails when a report or a figure is missing, or when a build misses 2.5 ns
by the layout estimate.

Synthesis gives two setup slacks, and we report both:

* The slack by the layout estimate counts wires, the clock tree and the
  buffers and sizing that repair adds. A build must meet the clock by this
  figure.
* The slack with estimated wires takes ideal clocks and wire loads by
  fan-out alone, before any repair. A net with a wide fan-out is timed
  unbuffered, so this figure is the more pessimistic one.

Note that synthesis trades any time to spare for area. A build that meets
the clock by the layout estimate therefore meets it by a few picoseconds,
and its slack with estimated wires moves by a hundred picoseconds or more
between runs of nearly the same RTL.

Built flat, the coherent build with its four slices ran out of memory after
13 minutes. Both builds are therefore synthesized with their large repeated
units built apart (``SYNTH_KEEP`` in ``syn/syn.mk``), each with the ports of
its text, and the top is built around them.

.. list-table::
   :header-rows: 1

   * - Build
     - Units built apart
   * - coherent
     - ``csw_ingress``, ``csw_egress``, ``csw_slice``
   * - pooling
     - ``csw_ingress``, ``csw_egress``, ``csw_fab_first``, ``csw_fab_elem``

Each ingress and egress has its own port number, so every instance is still
built, but one at a time. Synthesis does not optimize across these borders
and builds each unit for the least time that any of its instances leaves it.
The layout estimate still times the whole build across the borders.

Unit borders
~~~~~~~~~~~~

A port unit (ingress, egress) and a central unit (the allocator and
crossbar, a fabric stage, the route table, the register block, the
port-to-slice network) sit far apart on the die, and the wire between them
takes a large part of the cycle. The constraints therefore assume one rule
at every such border: each signal leaves a register on one side and meets
at most a short decode on the other. Between the stages of the multistage
fabric the same holds from element to element. A unit synthesized alone has
its inputs arrive 500 ps into the cycle (below), which is the budget this
rule leaves for the wire and the decode. Where a border signal changes what
a unit sees, the unit's notes say so (for example the registered grant in
``doc/allocator.rst``, The border).

Register copies
~~~~~~~~~~~~~~~

A register that every port reads drives a wire across the whole die. We
replicate such registers in the RTL instead of leaving the fan-out to the
buffers of repair:

* Each egress keeps one copy of its published credit (``egr_credit_o``) per
  ingress, because every ingress reads every egress's figure in its routing
  cycle.
* The timer tick has one copy per ingress, and one more for the multistage
  fabric.
* The link-up register of each port has a second copy for its egress.
* Every ingress and every slice keeps its own copy of the route table,
  written from one registered broadcast of the register block
  (``doc/ingress.rst``, Routing). The copies hold 25,600 registers in the
  coherent build and 49,152 in the pooling build.

The copies carry the ``dont_touch`` attribute, because synthesis would
otherwise merge registers that always hold the same value. They add
6,144 credit registers to the coherent build and 24,576 to the pooling
build, which the register counts below include.

Results
~~~~~~~

Both builds are synthesized at high effort (``SYNTH_BUILD_EFFORT``), which
also builds every unit at medium effort and keeps the better result. The
figures below come from one plain ``make synth`` in a fresh clone of commit
b40ad29 on eight threads, beside top-level simulations on the same machine.

.. list-table:: ``make synth``, slow corner, 2.5 ns, high effort
   :header-rows: 1

   * - Figure
     - coherent
     - pooling
   * - RTL measured
     - commit b40ad29
     - commit b40ad29
   * - cells (registers)
     - 3,026,432 (527,340)
     - 7,621,544 (1,184,591)
   * - cell and macro area
     - 877,836 um\ :sup:`2`
     - 1,222,760 um\ :sup:`2`
   * - setup slack by the layout estimate
     - -15 ps, in an ingress, from an rx data register into a
       second-message register of its VOQs
     - -32 ps, by a unit's own estimate (see below): an ingress's offer
       register into its port ``alloc_req_o``
   * - setup slack with estimated wires
     - -532 ps, from a crossbar output register into the slot registers
       of egress 12's buffer
     - -587 ps, from a copy of the class weights in ``csw_fab`` into the
       class order's deficit flags of a first-stage output
   * - peak memory by the synthesis report
     - 5.4 GB
     - 6.5 GB
   * - wall time
     - 5 minutes (1,515 CPU seconds)
     - 12 minutes (2,849 CPU seconds)

Neither build meets 2.5 ns by the layout estimate yet, and ``make synth``
fails on that. The latest path moves by tens of picoseconds between runs of
nearly the same RTL: on commits dd06f39 and b40ad29, which differ only in
the top's read of the stalled flags, the coherent build's latest path ran
inside an ingress, whose RTL is the same in both, at -3 ps and at -15 ps.

In the pooling build the elements are timed by their own estimates, and
there the class order meets the clock: the class weights reach the deficit
flags with 26 ps to spare on b40ad29. With estimated wires the deficit
flags still fail (-587 ps from a first-stage weight copy in ``csw_fab``),
because that figure times the copy's fan-out unbuffered.

With more than 4 million cells the layout estimate of the pooling build
times each unit built apart by its own estimate, which takes a guessed
share of the period at each port, and the top's own logic and the wires
between the units with those shares. Its slack is the worst of these, on
b40ad29 an ingress's offer into its port. The borders and unit paths that
miss are listed in the README's known issues (Timing at 400 MHz). In both
builds the register block's latest path starts at ``paddr_i``.

``make synth SYNTH_TOP=<module>`` synthesizes one module at its default
parameters, which are the coherent build's, into ``build/synth-<module>/``.
A unit alone has its inputs arrive 500 ps into the cycle, as the
constraints set for the switch's own ports, so paths that inside the build
start at a register of a neighbouring unit start late there.

.. list-table:: ``make synth SYNTH_TOP=<module>``, slow corner, 2.5 ns
   :header-rows: 1

   * - Module
     - RTL
     - Cells
     - Slack by the layout estimate
     - Slack with estimated wires
   * - ``csw_ingress``
     - c92b6b2
     - 52,892
     - +33 ps
     - +3 ps (from ``egr_credit_i`` into a queue's second entry)
   * - ``csw_ingress``, ``SYNTH_PARAMS="NUM_PORTS=16 VCS_PER_CLASS=2
       FLIT_W=512 FILTER=1"`` (the coherent build's ingress)
     - 5caf652, before the registers in front of the slice operations and
       the route-table copy
     - 67,786
     - +18 ps
     - -112 ps (from ``rx_data_q`` into a queue's aged flag; 234 of the 301
       failing endpoints are next pointers of the slice-operation lists)
   * - the same
     - d15f7c4
     - 72,273
     - +7 ps
     - -110 ps (from ``egr_credit_i`` into a queue's aged flag; 11 failing
       endpoints, all in the queues, none in the slice operations)
   * - ``csw_ingress``, ``SYNTH_PARAMS="NUM_PORTS=32 VCS_PER_CLASS=2
       FLIT_W=256 FILTER=0"`` (the pooling build's ingress)
     - 5caf652, before the route-table copy
     - 75,164
     - +2 ps
     - -44 ps (from ``route_table_i`` through a wait-queue release into a
       queue's aged flag)
   * - the same
     - 2d8d486
     - 80,752
     - +5 ps
     - -140 ps (from ``rx_data_q`` through the tracker lookup into a
       queue's aged flag)
   * - ``csw_egress``
     - c92b6b2
     - 27,286
     - +11 ps
     - -100 ps (from ``fab_meta_i`` through the tx pick into the shared
       credit flags)
   * - ``csw_egress``
     - with the credit copies
     - 29,452
     - 0 ps
     - -292 ps (the same path)
   * - ``csw_egress``
     - 5caf652, with the credit stall
     - 31,814
     - +12 ps
     - -70 ps (from a dedicated credit through the tx pick into the
       departure header register)
   * - ``csw_egress``
     - b11e523, with a credit-stall timer per class
     - 31,937
     - +27 ps
     - -206 ps (from a generated-message queue's read pointer through the
       tx pick into the departure header register)
   * - ``csw_egress``
     - 02c7c22, with the stall per class
     - 32,766
     - +32 ps
     - -14 ps (from a snoop-copy ring's read pointer through the tx pick
       into the ``spare`` flags)
   * - ``csw_fab_elem``, ``SYNTH_PARAMS=NUM_DEST=32`` (a middle element of
       the pooling build)
     - a376d9b
     - 444,097
     - +13 ps
     - -229 ps (from ``in_meta_i`` through the offer of an arriving message
       and the grant into an input's read slot)
   * - the same
     - 43c531f
     - 372,531
     - -65 ps (from a queue's waiting flag into the second-message
       registers of another input's queue)
     - -145 ps (the same path)
   * - the same, with each queue's next state selected by its bit of the
       won grant
     - d6a7909
     - 375,651
     - -7 ps (from a queue's waiting flag into the crossbar's data
       registers)
     - -165 ps (the same path)
   * - the same, with aged grants charged to their class without a new
       round or the turn
     - 5ed8420
     - 376,000
     - +61 ps (from ``class_weight_i`` into a deficit flag of an output's
       class order)
     - +4 ps (from a queue's waiting flag into the free-slot flags of
       another input)
   * - the same, with the class order's select by the grant's class and
       level pair
     - 6ab61f0
     - 375,411
     - +42 ps (from a queue's waiting flag into the read address of its
       input buffer)
     - -30 ps (from a registered credit into a room flag of that output's
       allocator credit unit)
   * - ``csw_fab_elem``, ``SYNTH_PARAMS="BUF_DEPTH=48 OUT_DEPTH=48
       OUT_REQ_KEEP=10 OUT_QUEUE_CAP=12 OUT_OUTPUT_CAP=20 NUM_DEST=32"``
       (a middle element of the pooling build with its queue caps)
     - 43c531f
     - 385,707
     - +92 ps (from a queue-cap open flag into another output's charge
       register)
     - -75 ps (from an output's registered credit into a room flag of
       that output's allocator credit unit)
   * - the same
     - 5ed8420
     - 384,964
     - -19 ps (from an output's registered credit into a room flag of that
       output's allocator credit unit)
     - -61 ps (the same kind of path, 5 failing endpoints, all room flags)
   * - the same
     - 6ab61f0
     - 386,006
     - +138 ps (from a queue-cap open flag into another output's charge
       register)
     - -90 ps (from an output's registered credit into a room flag of that
       output's allocator credit unit)
   * - ``csw_fab_first``, ``SYNTH_PARAMS="BUF_DEPTH=48 REQ_KEEP=10"`` (the
       pooling build's first stage)
     - a376d9b
     - 160,160
     - +53 ps
     - -23 ps (from a path's open flag into the pick registers)
   * - ``csw_fab_first``, ``SYNTH_PARAMS="BUF_DEPTH=48 REQ_KEEP=10"``,
       with the reservations of aged pinned heads
     - 3f6944c
     - 178,500
     - +59 ps (from ``req_i`` to ``gnt_o``)
     - -133 ps (from ``req_i`` to ``gnt_o``)
   * - ``csw_fab_first``, ``SYNTH_PARAMS="BUF_DEPTH=48 REQ_KEEP=10"``,
       with reservations of every aged head and the path credits registered
       where they enter
     - 6ea8602
     - 194,502
     - +47 ps (from ``path_open_q`` to ``gnt_o``)
     - -47 ps (from a reservation register through the hold mask to
       ``gnt_o``)
   * - the same, with the busy and hold masks applied after the select of
       the picked heads
     - 2efa8e9
     - 192,593
     - +62 ps (from ``path_open_q`` to ``gnt_o``)
     - +91 ps (from ``req_i`` to ``gnt_o``)
   * - the same, with the class order of every path and the grant's class
       and level pair selecting it
     - 6ab61f0
     - 271,712
     - +12 ps (from a room flag into the deficit flags of the same path)
     - -234 ps (from a path's registered credit into a room flag)
   * - ``csw_alloc``, with its reservations in ``csw_alloc_reserve``
     - 3f6944c
     - 66,001
     - +41 ps (from ``req_i`` to ``gnt_o``)
     - -37 ps (from ``req_i`` to ``gnt_o``)
   * - ``csw_alloc``, ``SYNTH_PARAMS=GNT_REG=1`` (the flat fabric's
       registered grant)
     - 11618e2
     - 78,034
     - +36 ps (from a room flag through the grant into another output's
       room flag)
     - -75 ps (from a freed-flit register into a room flag); +147 ps into
       the grant registers
   * - the same, with the class order of every output and the grant's
       class and level pair selecting it
     - 6ab61f0
     - 116,241
     - +2 ps (from ``class_weight_i`` into a deficit flag)
     - -42 ps (the same kind of path)
   * - ``csw_ingress``, with the registered grant and its read-ahead
     - 11618e2
     - 55,800
     - +5 ps (from the rx registers into a queue's aged flag)
     - +17 ps (the same kind of path)
   * - ``csw_order_route``, ``SYNTH_PARAMS=FILTER=1``
     - 3f6944c
     - 5,923
     - +30 ps (from a wait queue's destination register into an ordering
       count register)
     - +105 ps
   * - ``csw_order_route``, ``SYNTH_PARAMS=FILTER=1``
     - 496f6a9, before the wait-queue fix
     - 5,889
     - +16 ps (from the same register to ``next_we_o``)
     - +91 ps
   * - ``csw_ingress_rx``
     - 3f6944c
     - 1,730
     - +416 ps (from ``rx_vc_i`` to ``coh_kind_o``)
     - +516 ps
   * - ``csw_ingress_rx``
     - 496f6a9, before the wait-queue fix
     - 1,734
     - +297 ps (the same path)
     - +405 ps

The rows on 3f6944c were synthesized on main at commit da606b7, whose last
change to ``rtl/`` is 3f6944c, with two threads (``SYNTH_THREADS=2``). The
rows on 496f6a9 were synthesized the same way from an export of the tree at
the parent of 3f6944c, whose last change to ``rtl/`` is 496f6a9. The rows
on 11618e2 were synthesized with three threads, as were those of the
middle element on 43c531f and d6a7909, each in about 30 seconds of wall
time and 1.1 GB. The middle element's rows on 5ed8420 and its row with the
queue caps on 43c531f were synthesized with two threads, each in 30 to 75
seconds and under 1 GB, the 43c531f row from an export of that commit's
tree. On 1fd6fdf, the RTL before
the registered grant, the same runs gave ``csw_alloc`` exactly its row above
and ``csw_ingress`` 51,792 cells, +5 ps (from ``egr_credit_i`` into a
queue's aged flag) and +94 ps.

The rows on 6ab61f0 were synthesized with three threads, with a peak of
603 MB and 958 MB by the synthesis report. On the RTL of 4ff3b71 the same
commands gave ``csw_alloc`` 115,702 cells, +4 ps and -58 ps, and
``csw_fab_first`` 270,397 cells, +1 ps and -134 ps ("Switch allocator and
flat crossbar", Timing, and "Multistage fabric", Stage one and the path
choice). With an order selected for every candidate ahead of the grant
(commit 4cf485d) they gave ``csw_alloc`` 126,610 cells, +27 ps and -7 ps,
and ``csw_fab_first`` 275,554 cells, -15 ps (from ``req_i`` into the pick
registers) and -190 ps (from ``class_weight_i`` into a deficit flag).

The first stage and the allocator gave exactly the cells and slacks of
their runs in the landing that added the reservations ("Multistage fabric",
Stage one and the path choice, and "Switch allocator and flat crossbar",
Timing). The allocator was measured there before its reservations moved
into ``csw_alloc_reserve``, and the first stage before its header comment
and its class compare changed. The first stage took 82 s of wall time and
545 MB, the allocator 60 s and 383 MB, and each of the other two a few
seconds. Note that the order router's latest path by the layout estimate
runs from register to register, so its small margin is the usual trade of
spare time for area rather than a late input.

None of these units misses 2.5 ns by the layout estimate on the RTL of
6ab61f0. The middle element with the pooling build's buffers and queue caps
gave -19 ps on 5ed8420, +92 ps on 43c531f and +138 ps on 6ab61f0, although
the logic of its latest path, the room flags, is the same on all three, so
that figure moves by more than 100 ps between runs of nearly the same RTL.
The rows on 6ab61f0 were synthesized on main at commit 591c3ab with two
threads, in under 1.1 GB each.
"Multistage fabric" (Timing of the element) gives its figures at
``NUM_DEST=32`` with the element's other defaults. The egress
path from ``fab_meta_i`` still takes nearly the whole cycle, because a
fabric flit can be picked for tx, bypassing the buffer, in the cycle it
arrives, and that pick sets the credit reservation. Inside a build that
input comes from a register of the crossbar or of a fabric element, which
then has only about 120 ps to reach the egress. A register on the egress's
fabric input would end this, at one more cycle of zero-load latency, which
the coherent build's 6-cycle and the pooling build's 10-cycle targets leave
room for exactly once. It is not done yet.

Constraints
-----------

The constraints in ``syn/csw.sdc`` use SDC commands that OpenROAD accepts.
Every port except the clock has separate minimum and maximum delays (50 ps
and a fifth of the period). The same file constrains a unit that is laid
out alone, so its ports are timed as if they were ports of the switch. Its
``rst_ni`` is then the output of the last reset synchronizer stage, and its
release is timed for recovery and removal like any other input. At the top
of a build ``rst_ni`` goes to the synchronizer alone and has a false path,
because the synchronizer takes it asynchronously.

Layout
------

``make pnr`` takes each unit of ``PNR_BLOCKS`` in ``syn/syn.mk`` through
these steps, in ``build/pnr/<module>/``:

#. synthesis of the module at its parameters (``<module>_PNR_PARAMS``, by
   default the coherent build's), with its inner stages kept for the
   equivalence check;
#. the OpenROAD flow scripts from floorplan to the final layout, on that
   netlist, with ``syn/config.mk`` and ``syn/csw.sdc``, at the WC and BC
   corners;
#. ``syn/pnr_report.tcl``, which counts the signal nets without a routed
   wire and the markers of the router's DRC report, and reads the worst
   setup, hold, recovery and removal slack at each corner from the
   extracted parasitics, with the recovery and removal checks switched on;
#. the equivalence checker, which proves the routed netlist (without fill,
   tap and decap cells) equal to the module's RTL for every run that starts
   with the reset held for two clock ticks.

A unit passes when every net is routed, there is no DRC marker, no setup,
hold, recovery or removal slack is negative at either corner and the proof
holds. Recovery and removal are the checks of the asynchronous clear pins
against the clock, which the timer keeps in a path group of their own, and
the setup and hold figures cover every other check. ``syn/pnr_summary.py``
reads the reports of a unit and writes its line of
``build/pnr/summary.rpt``: module, parameters, cells after synthesis,
unrouted nets, DRC markers, setup, hold, recovery and removal slack at WC,
the same at BC, the equivalence result, the last commit of ``rtl/`` and the
verdict. A figure that is missing or does not parse fails the unit. The
report also writes ``pnr_reset.rpt`` with the number of timed clear pins
and the worst recovery and removal paths at each corner.
``make pnr-<module>`` runs one unit, and ``make pnr`` runs them all, prints
the summary as the table below (``syn/pnr_summary.py --table``, into
``build/pnr/summary.rst``) and fails if a unit does not pass. The flow runs
with three threads (``PNR_THREADS``).

Sizes
~~~~~

The coherent build, at 2.4 million cells, is far too large to lay out whole
here, so the units are laid out one by one at the coherent build's
parameters. A unit with more than 40,000 cells is laid out at smaller values
of its own parameters, or as its parts. The cell counts below are those of
the synthesis step of ``make pnr-<module>`` at the parameters named, on the
RTL of the commit given with each count.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at the coherent build's size
     - Laid out as
   * - ``csw_alloc``
     - 47,945 (bcced2d)
     - ``NUM_IN=8``, ``NUM_OUT=8``, ``GNT_REG=1`` (43,126 cells, 43c531f, past 40,000 since the class order and laid out at this size all the same)
   * - ``csw_xbar``
     - 77,801 (bcced2d)
     - ``NUM_IN=8``, ``NUM_OUT=8`` (25,535 cells, 3f6944c)
   * - ``csw_coh_net``
     - 87,821 (bcced2d), and 47,227 at 8 ports with one VC per class
       (c92b6b2)
     - ``NUM_PORTS=4``, ``VCS_PER_CLASS=2`` (36,907 cells, f1ebae3), with
       the coherent build's 7-entry completion queues
   * - ``csw_ingress``
     - 51,440 (bcced2d)
     - its parts: ``csw_ingress_rx``, ``csw_ingress_decode`` (with
       ``FILTER=1``), ``csw_ingress_credit``, ``csw_ingress_err``,
       ``csw_ingress_buf``, ``csw_ingress_coh``, ``csw_ingress_voq``,
       ``csw_route_compute``, ``csw_order_route`` (with ``FILTER=1``),
       ``csw_order`` and ``csw_order_queue``
   * - ``csw_slice_core``
     - 164,268 with a 16K-entry filter (bcced2d)
     - its parts: ``csw_slice_arb``, ``csw_sf_check``, ``csw_slice_decide``,
       ``csw_trk_pend``, ``csw_sf_bank`` and ``csw_trk``
   * - ``csw_trk``
     - 144,536 (ea2f1c5)
     - ``ENTRIES=48``, ``KEPT=16``, a quarter of the package's entries with
       the same third kept back from requests (34,764 cells, fa9963e)
   * - ``csw_fab_elem``
     - 360,691 as a middle element of the pooling build (027e7c7, ``make
       synth``)
     - its parts: ``csw_fab_in`` with ``NUM_OUT=32`` (38,446 cells,
       027e7c7), ``csw_fab_cap``
       with ``NUM_OUT=32`` (11,962, 43c531f), ``csw_fab_share`` (887,
       2fba03d), ``csw_xbar_reg`` (13,264),
       ``csw_alloc_match`` (18,446) and ``csw_alloc``
   * - ``csw_fab_first``
     - 160,160 as the pooling build's first stage (a376d9b, ``make synth``)
     - its parts: ``csw_fab_cap``, ``csw_fab_share``, ``csw_xbar_reg``,
       ``csw_alloc_match``
       and ``csw_alloc_reserve`` with ``NUM_IN=8``, ``NUM_OUT=4`` (513
       cells, 3f6944c)

Floorplan and constraints
~~~~~~~~~~~~~~~~~~~~~~~~~

Four settings differ from the flow's defaults:

* Pins take every track (``PLACE_PINS_ARGS``). Several units have more port
  bits than the perimeter of a die sized by their logic has places for at
  every second track. Where even that is too few, the unit gets a lower
  core utilization (``<module>_PNR_UTILIZATION``). The egress and the
  ingress VOQ get one too, to leave room for their hold buffers.
* Units with register-file macros (``csw_snp_mcast``, ``csw_trk_pend``,
  ``csw_ingress_coh`` and ``csw_trk``) and the filter bank
  (``csw_sf_bank``) have their macros placed by ``syn/macro_edges.tcl``
  instead of the macro placer (``MACRO_PLACEMENT_TCL``), with rows kept 4 um
  from each macro (``MACRO_ROWS_HALO_X``). The macros are stacked against
  the left and right core edges, each turned so that its pin edge faces the
  logic, on a 2.16 um grid that puts every pin on an M4 track. When a column
  reaches the top of the core, the next column on that side starts further
  in, about 7 um from the pins of the outer one. No row fits in that
  channel, and the router crosses it and the inner column above M4, where
  the macros have no obstruction.

  The filter bank's 32 ``fakeram7_256x256`` macros are placed differently
  (``MACRO_EDGE_PARTS=4``). Each of its two sub-banks is a RAM of four rows
  by four columns of tiles, and the eight tiles of one column share their
  write data and their read multiplexer. The script sorts the macros by
  column, splits the core into four parts side by side, and gives each part
  one column, with four macros on each side of a 73 um strip that holds
  that column's logic. The core is about 567 um wide and 362 um tall (45
  percent, aspect ratio 0.64). Every macro then faces its own logic, and
  no macro's wires have to pass over another macro. On c14fa22 global
  routing left 95 gcell edges with overflow, and the detailed router
  finished with no marker.
* The ports are timed against a virtual clock ``clk_port`` whose source
  latency (80 ps) stands for the clock tree behind the registers that drive
  and read them, and ``clk`` carries the same latency as its ideal estimate
  until the tree is built. The reason is written in ``syn/csw.sdc``. The
  minimum port delay stays 50 ps and the maximum a fifth of the period.
* ``rst_ni`` of a unit laid out alone is one of those inputs, with the same
  two delays, because inside the switch it comes from the last stage of the
  reset synchronizer, a register of the same clock. Its release is then
  checked for recovery and removal at every clear pin of the unit, and the
  router buffers it like any other net of wide fan-out. Only at the top of
  a build (``csw_top``, ``csw_coherent`` and ``csw_pooling``, as in ``make
  synth``) does ``rst_ni`` go to the synchronizer alone, which takes it
  asynchronously, so there it has a false path.
* Hold is repaired once more after the clock tree (``syn/post_cts.tcl``),
  with no cap on the number of buffers. The smallest units' trees are about
  as deep as the port clock's latency (79 to 85 ps), but the snoop multicast
  engine's is 200 ps, so its inputs still need 2,127 hold buffers (1,704
  in the flow's own pass and 423 after the tree).

The edge columns come from two attempts on the snoop multicast engine. The
macro placer had set two of its ``fakeregfile_128x64`` macros (three then,
four now) with their pin edges facing each other across a channel of about
7 um, and the router ended with 889 markers along those edges. Every signal
pin of these macros is on M4 at the edge, 0.024 um from a power stripe of
the macro. With the macros in edge columns, 382 of the 450 markers left
after the router's fifth pass lay at the right column's pins, which sat
exactly on M5 tracks, so that the router put a via on each pin and its M4
landing came too close to the stripe. The left column's pins lay 0.032 um
past an M5 track and had 4, so ``syn/macro_edges.tcl`` now sets
every macro that way. The next run routed with no marker.

Results
~~~~~~~

The table is the output of ``syn/pnr_summary.py --table`` on the summary
lines of the 34 units, in the order of ``PNR_BLOCKS``, all laid out with
``rst_ni`` timed. Every unit was laid out alone by ``make pnr-<module>``, on a
machine shared with other work, with three threads (two for
``csw_alloc_reserve`` and for the three units laid out on 5ed8420). The RTL
column gives the last change to ``rtl/`` in the commit that each was laid
out from. The rows with f1ebae3 were laid out on commit e3dbdb9 or its
parent 7c2faf7, whose report differs only for a unit without clear pins,
and those with bffa8e2, 7051d91, 43c531f and 5ed8420 on those commits.
``csw_fab_share`` was laid out on commit 1c9fe2e, whose RTL is that of
2fba03d. The files of every unit of a
row with f1ebae3 or bffa8e2 are the same at 7051d91, apart from the package,
which since gained only the class-weight type that the allocator uses. From
7051d91 to 43c531f only the class order (``csw_alloc_credit``), the queue
caps and their shares and the fabric elements that hold them changed, and
``csw_fab_share`` is the same at 2fba03d and 43c531f. From 43c531f to
5ed8420 only ``csw_alloc``, ``csw_alloc_credit``, ``csw_fab_first``,
``csw_fab_elem`` and ``csw_fab_in`` changed. The three of them that are
units of the table were laid out again, and the other two are laid out only
through their parts, so every row holds for the RTL of 5ed8420. From
5ed8420 to 6ab61f0 only ``csw_alloc_credit`` changed. It and ``csw_alloc``,
the one other unit of the table that holds it, were laid out again on
6ab61f0, so every row holds for that RTL too. ``make pnr`` was not run as a
whole.

.. list-table:: ``make pnr-<module>``, 2.5 ns, WC and BC corners
   :header-rows: 1

   * - Module
     - Parameters
     - Cells
     - Unrouted
     - DRC
     - Setup WC
     - Hold WC
     - Recovery WC
     - Removal WC
     - Setup BC
     - Hold BC
     - Recovery BC
     - Removal BC
     - Equivalence
     - Verdict
     - RTL
   * - ``csw_snp_mcast``
     - coherent
     - 33,973
     - 0
     - 0
     - +566 ps
     - +67 ps
     - +1,520 ps
     - +78 ps
     - +1,564 ps
     - +17 ps
     - +1,737 ps
     - +94 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_order``
     - coherent
     - 2,806
     - 0
     - 0
     - +959 ps
     - +80 ps
     - +1,761 ps
     - +131 ps
     - +1,241 ps
     - +46 ps
     - +1,857 ps
     - +124 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_order_queue``
     - coherent
     - 1,637
     - 0
     - 0
     - +1,112 ps
     - +99 ps
     - +1,852 ps
     - +58 ps
     - +1,402 ps
     - +52 ps
     - +1,892 ps
     - +91 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_order_route``
     - FILTER=1
     - 6,023
     - 0
     - 0
     - +549 ps
     - +42 ps
     - +1,829 ps
     - +71 ps
     - +1,038 ps
     - +43 ps
     - +1,885 ps
     - +93 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_route_compute``
     - coherent
     - 710
     - 0
     - 0
     - +525 ps
     - +183 ps
     - none
     - none
     - +1,024 ps
     - +142 ps
     - none
     - none
     - proved
     - pass
     - f1ebae3
   * - ``csw_route_table``
     - coherent
     - 4,266
     - 0
     - 0
     - +1,694 ps
     - +46 ps
     - +1,751 ps
     - +74 ps
     - +1,816 ps
     - +44 ps
     - +1,846 ps
     - +100 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_regs``
     - coherent
     - 12,557
     - 0
     - 0
     - +1,250 ps
     - +46 ps
     - +1,454 ps
     - +75 ps
     - +1,374 ps
     - +37 ps
     - +1,706 ps
     - +96 ps
     - proved
     - pass
     - bffa8e2
   * - ``csw_err``
     - coherent
     - 9,438
     - 0
     - 0
     - +963 ps
     - +60 ps
     - +1,120 ps
     - +87 ps
     - +1,470 ps
     - +25 ps
     - +1,551 ps
     - +90 ps
     - proved
     - pass
     - bffa8e2
   * - ``csw_alloc``
     - NUM_IN=8, NUM_OUT=8, GNT_REG=1
     - 43,739
     - 0
     - 0
     - +518 ps
     - +74 ps
     - +1,248 ps
     - +98 ps
     - +1,249 ps
     - +33 ps
     - +1,627 ps
     - +99 ps
     - proved
     - pass
     - 6ab61f0
   * - ``csw_alloc_credit``
     - coherent
     - 2,137
     - 0
     - 0
     - +411 ps
     - +49 ps
     - +1,837 ps
     - +51 ps
     - +1,205 ps
     - +48 ps
     - +1,880 ps
     - +91 ps
     - proved
     - pass
     - 6ab61f0
   * - ``csw_xbar``
     - NUM_IN=8, NUM_OUT=8
     - 25,535
     - 0
     - 0
     - +1,403 ps
     - +59 ps
     - +1,861 ps
     - +75 ps
     - +1,683 ps
     - +57 ps
     - +1,912 ps
     - +84 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_slice_arb``
     - coherent
     - 946
     - 0
     - 0
     - +677 ps
     - +97 ps
     - +1,953 ps
     - +64 ps
     - +1,098 ps
     - +46 ps
     - +1,941 ps
     - +94 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_sf_check``
     - coherent
     - 1,768
     - 0
     - 0
     - +241 ps
     - +146 ps
     - none
     - none
     - +893 ps
     - +123 ps
     - none
     - none
     - proved
     - pass
     - f1ebae3
   * - ``csw_slice_decide``
     - coherent
     - 3,258
     - 0
     - 0
     - +400 ps
     - +100 ps
     - none
     - none
     - +975 ps
     - +100 ps
     - none
     - none
     - proved
     - pass
     - bffa8e2
   * - ``csw_trk_pend``
     - coherent
     - 5,721
     - 0
     - 0
     - +828 ps
     - +42 ps
     - +1,746 ps
     - +63 ps
     - +1,647 ps
     - +38 ps
     - +1,841 ps
     - +88 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_sf_bank``
     - coherent
     - 20,869
     - 0
     - 0
     - +107 ps
     - +62 ps
     - +1,492 ps
     - +99 ps
     - +1,063 ps
     - +38 ps
     - +1,724 ps
     - +82 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_trk``
     - ENTRIES=48, KEPT=16
     - 34,764
     - 0
     - 0
     - +646 ps
     - +41 ps
     - +1,591 ps
     - +78 ps
     - +1,077 ps
     - +43 ps
     - +1,772 ps
     - +98 ps
     - proved
     - pass
     - bffa8e2
   * - ``csw_ingress_rx``
     - coherent
     - 1,728
     - 0
     - 0
     - +872 ps
     - +88 ps
     - +1,682 ps
     - +116 ps
     - +1,199 ps
     - +45 ps
     - +1,814 ps
     - +118 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_ingress_decode``
     - FILTER=1
     - 39
     - 0
     - 0
     - +1,170 ps
     - +100 ps
     - none
     - none
     - +1,343 ps
     - +100 ps
     - none
     - none
     - proved
     - pass
     - f1ebae3
   * - ``csw_ingress_credit``
     - coherent
     - 1,387
     - 0
     - 0
     - +1,004 ps
     - +80 ps
     - +1,783 ps
     - +111 ps
     - +1,345 ps
     - +37 ps
     - +1,862 ps
     - +116 ps
     - proved
     - pass
     - bffa8e2
   * - ``csw_ingress_err``
     - coherent
     - 3,801
     - 0
     - 0
     - +1,328 ps
     - +33 ps
     - +1,833 ps
     - +53 ps
     - +1,418 ps
     - +39 ps
     - +1,884 ps
     - +84 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_ingress_buf``
     - coherent
     - 14,212
     - 0
     - 0
     - +552 ps
     - +29 ps
     - +1,543 ps
     - +71 ps
     - +1,041 ps
     - +43 ps
     - +1,754 ps
     - +90 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_ingress_coh``
     - coherent
     - 14,170
     - 0
     - 0
     - +1,172 ps
     - +45 ps
     - +1,610 ps
     - +74 ps
     - +1,408 ps
     - +38 ps
     - +1,784 ps
     - +92 ps
     - proved
     - pass
     - bffa8e2
   * - ``csw_ingress_voq``
     - coherent
     - 34,567
     - 0
     - 0
     - +397 ps
     - +75 ps
     - +1,389 ps
     - +98 ps
     - +1,133 ps
     - +44 ps
     - +1,675 ps
     - +106 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_egress_buf``
     - coherent
     - 9,836
     - 0
     - 0
     - +1,226 ps
     - +35 ps
     - +1,572 ps
     - +94 ps
     - +1,593 ps
     - +38 ps
     - +1,778 ps
     - +94 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_egress_gen``
     - coherent
     - 13,016
     - 0
     - 0
     - +158 ps
     - +35 ps
     - +1,918 ps
     - +37 ps
     - +854 ps
     - +38 ps
     - +1,920 ps
     - +74 ps
     - proved
     - pass
     - 7051d91
   * - ``csw_egress``
     - coherent
     - 33,794
     - 0
     - 0
     - +404 ps
     - +50 ps
     - +1,537 ps
     - +74 ps
     - +1,264 ps
     - +38 ps
     - +1,754 ps
     - +79 ps
     - proved
     - pass
     - 7051d91
   * - ``csw_coh_net``
     - NUM_PORTS=4, VCS_PER_CLASS=2
     - 36,907
     - 0
     - 0
     - +818 ps
     - +45 ps
     - +1,733 ps
     - +91 ps
     - +1,172 ps
     - +33 ps
     - +1,848 ps
     - +100 ps
     - proved
     - pass
     - bffa8e2
   * - ``csw_fab_in``
     - NUM_OUT=32
     - 41,314
     - 0
     - 0
     - +830 ps
     - +38 ps
     - +1,544 ps
     - +80 ps
     - +1,424 ps
     - +39 ps
     - +1,752 ps
     - +95 ps
     - proved
     - pass
     - 5ed8420
   * - ``csw_fab_cap``
     - NUM_OUT=32
     - 11,962
     - 0
     - 0
     - +1,134 ps
     - +71 ps
     - +1,761 ps
     - +87 ps
     - +1,551 ps
     - +48 ps
     - +1,841 ps
     - +102 ps
     - proved
     - pass
     - 43c531f
   * - ``csw_fab_share``
     - coherent
     - 887
     - 0
     - 0
     - +887 ps
     - +93 ps
     - +1,830 ps
     - +60 ps
     - +1,442 ps
     - +42 ps
     - +1,882 ps
     - +95 ps
     - proved
     - pass
     - 2fba03d
   * - ``csw_xbar_reg``
     - coherent
     - 13,264
     - 0
     - 0
     - +1,630 ps
     - +35 ps
     - +1,804 ps
     - +76 ps
     - +1,787 ps
     - +57 ps
     - +1,874 ps
     - +91 ps
     - proved
     - pass
     - f1ebae3
   * - ``csw_alloc_match``
     - coherent
     - 19,006
     - 0
     - 0
     - +224 ps
     - +70 ps
     - +1,368 ps
     - +90 ps
     - +887 ps
     - +37 ps
     - +1,665 ps
     - +99 ps
     - proved
     - pass
     - 7051d91
   * - ``csw_alloc_reserve``
     - NUM_IN=8, NUM_OUT=4
     - 513
     - 0
     - 0
     - +1,489 ps
     - +79 ps
     - +1,839 ps
     - +47 ps
     - +1,719 ps
     - +39 ps
     - +1,881 ps
     - +88 ps
     - proved
     - pass
     - 7051d91

Every unit of the first table passes. ``csw_sf_check``,
``csw_ingress_decode`` and ``csw_route_compute`` hold no register, so they
have no clear pin and no recovery or removal check, and the table says
none. In the other units the release meets recovery with at least 1,120 ps
to spare at WC (the error block) and removal with at least 37 ps (the egress
generator). The router buffers ``rst_ni`` like any other net of wide
fan-out. In the ingress VOQ, which has the most clear pins (5,133), the
release reaches the last of them 757 ps after the port, hold buffers
included. The filter bank's clock tree is the deepest (526 ps to the
register that captures the worst release), and there the release takes
986 ps. ``syn/pnr_report.tcl`` writes these paths into ``pnr_reset.rpt``.

The reset tree of a whole build is not laid out. In the coherent build it
carries the release from the one synchronizer in ``csw_top`` to about
300,000 clear pins across the die, so its recovery and removal are not
timed by any target of the project.

The rows with 3f6944c were laid out from the RTL of main at commit da606b7
with two threads, and the rows with c14fa22 on main at commit 7534eb1 with
three threads. ``csw_regs`` was laid out on a565bb0 and the tracker on
fa9963e, each with two threads. ``csw_slice_decide`` (b11e523) was laid
out on that commit with three threads, and ``csw_ingress_credit`` (496f6a9)
and the egress (02c7c22) on main at the RTL of their rows. ``csw_fab_in``
is laid out at the size of a middle element. At the output element's size
(``make pnr-csw_fab_in csw_fab_in_PNR_PARAMS=NUM_OUT=8`` on 5ed8420) it has
17,105 cells, +1,072 ps setup and +36 ps hold slack at WC, and +1,438 ps
and +39 ps at BC, with recovery and removal met by +1,742 ps and +58 ps at
WC, and it is proved equal.

The operation network ``csw_coh_net`` and the tracker ``csw_trk`` are laid
out at 4 ports with the coherent build's two VCs per class and at 48
entries. Each holds a ``csw_fifo`` whose depth is not a power of two (the
operation network's completion queues have ``5 + VCS_PER_CLASS`` entries,
and the tracker's expiry queue has one entry per tracker entry). Such a
FIFO selects its head with an AND-OR over the entries, so a pointer code
past the last entry reads zero, and the equivalence checker needs no bound
on the pointer. At 48 entries the tracker's cold-state RAM is built from
two ``fakeregfile_64x64`` macros, which are placed in edge columns like
those of the other units.

The reservations of aged pairs (``csw_alloc_reserve``) moved out of the
allocator into a module of their own, which the fabric's first stage now
uses too. They have a row of their own at the first stage's 8 inputs and 4
paths. At the allocator's size they are laid out inside ``csw_alloc``.

An undecided proof and a missing figure each fail a unit. Each proof of
the first table took under 20 seconds.

With the port clock, most units need few hold buffers, and those on
``rst_ni`` serve its removal check. In the first table the error block took
260, the ingress VOQ 504, the snoop multicast engine 2,127 (1,704 in the
flow's own pass and 423 after the clock tree), the egress generator 1,480
and the operation network 4,510. In their earlier layouts the tracker took
1,797 and the egress 16,571 at 25 percent utilization. The filter bank's
clock tree reaches its registers after up to about 530 ps, so its inputs
took 23,303.

At the BC corner the timer passes over one arc of the XOR and XNOR cells
(a non-unate arc from A to Y) that the fast library has and the slow one,
which the design is linked to, does not. The two unate arcs of those pins
are timed at both corners.

With three threads, each unit of the first table took 40 seconds to 3
minutes with its synthesis and equivalence check, the largest being the
filter bank (159 s), the ingress VOQ (158 s), the operation network (134 s),
the crossbar at 8 ports (131 s) and the snoop multicast engine (115 s).
With two threads, the tracker took 8 minutes, and on 5ed8420 the class
order took 83 s, the allocator 226 s and ``csw_fab_in`` 271 s (92 s at
``NUM_OUT=8``).

These units have no row of their own:

.. list-table::
   :header-rows: 1

   * - Unit
     - Reason
   * - ``csw_fab_elem``, ``csw_fab_first``, ``csw_fab``, ``csw_slice_core``,
       ``csw_slice``, ``csw_ingress``, both builds whole
     - above 40,000 cells at every size of their own parameters that was
       tried, or laid out through their parts only


Gate level
----------

``make gate-synth`` synthesizes the 8-port build with its filter into
``build/gate/synth/``: 8 ports, one VC per class, 256-bit flits, the flat
crossbar, 16K filter entries in four slices, and four caching agents. The
slices are built apart, as in the coherent build, and the figures of the
run go to ``figures.rpt`` beside the netlist. A missed clock is printed but
does not fail this target, because the netlist is only simulated.

``make gate-test`` runs that netlist in the top-level testbench with
``GATE_TEST`` (``coh_flows`` by default) on seed ``GATE_SEED``. The test
runs the caching agents of the 8-port build on 16 shared lines, so caching
reads and writes pass through the slices, look up the filter and send
filtered snoops. The simulator uses the ASAP7 cell models of the flow's
platform without their timing (``-nospecify``) and the RAM macro models of
``rtl/prim/models``. ``syn/gate/csw_top_gate.sv`` stands in for
``csw_top``. It maps the testbench's port arrays onto the netlist's vectors
and asserts that every control output (``link_ready_o``,
``rx_crd_valid_o``, ``tx_valid_o``, ``pready_o``, ``pslverr_o`` and
``irq_o``) is 0 or 1 at every rising edge once the reset is released. Every
register and RAM word starts unknown, because the run has no random start
state.

The netlist shows unknown values that the RTL hides. An RTL index or if
statement with an unknown value simply skips its write or branch, while the
netlist's gates pass the unknown on. A field that the logic reads while its
entry is empty therefore needs a reset even where its valid bit makes the
value irrelevant. For example, the class of every generated-message queue
entry in the egress is reset (``csw_fifo`` with ``RESET_W``), because the
per-class pending flags of the credit stall index by the class of each queue
head whether or not the queue holds a message.

Every run of the table below was made on the RTL of commit 6ab61f0 (main
at 591c3ab), with the gate-level simulations one at a time beside the
synthesis of the pooling build on a machine shared with other runs. The
same runs on the RTL of 5ed8420, before the class order's select by the
grant's class and level pair, also passed with 1,582,454 cells (295,568
registers, +24 ps and -325 ps) and the same cycle and message counts.
Those on the RTL of 43c531f, before the class order's charge of aged
grants and the element's selection of queue next states by the won grant,
passed with 1,580,244 cells (295,534 registers, +28 ps by the layout estimate and
-273 ps with estimated wires, 3.4 GB peak, four threads) and the same
cycle and message counts. So did those on the RTL of 59c41d2 (before the
class order's correction for the current grant and the waiting classes of
the queue caps), with 1,580,211 cells and the same cycle and message counts
that ``make top-test`` gave on the RTL in MIN8 for ``coh_flows``,
``order_class_stall`` and ``stall_live_partner``.

.. list-table:: Gate level, RTL of commit 6ab61f0
   :header-rows: 1

   * - Run
     - Result
   * - ``make gate-synth SYNTH_THREADS=2`` (8 ports with the 16K-entry
       filter)
     - 1,583,971 cells (295,568 registers), +14 ps by the layout estimate
       (latest path inside a slice, from the filter bank's sub-bank read
       register to a victim-way register) and -358 ps with estimated wires
       (from an ingress's rx side register into a link register of its
       VOQ), 2.8 GB peak, 3.5 minutes of wall time and 376 CPU seconds
   * - ``make gate-test`` (``coh_flows``, seed 11)
     - passed in 1.5 minutes of wall time (3.9 GB peak resident size by GNU
       ``time``): 3,533 cycles, 2,138 messages delivered as the model
       predicts, 907 made by the switch matched to the model, none lost,
       682 sharer invariant checks, and no control output unknown out of
       reset
   * - ``make gate-test GATE_TEST=coh_capacity GATE_SEED=63``, on the same
       netlist
     - passed in 6 minutes: 23,095 cycles, 1,933 messages delivered and
       956 made by the switch matched to the model, none lost, 575 sharer
       invariant checks, 55 back-invalidate snoops (10 of them to a line
       that its own sharer was upgrading) with their 55 responses, and no
       control output unknown out of reset
   * - ``make gate-test GATE_TEST=order_class_stall GATE_SEED=52`` and
       ``GATE_TEST=stall_live_partner GATE_SEED=87``, on the same netlist
     - passed in 52 s and 115 s: 1,453 cycles with 1,837 messages
       delivered and 15 made by the switch, and 5,596 cycles with 2,680
       delivered (2 more counted as lost by the model when the partner
       retrains after the stall), and no control output unknown out of
       reset.
       The first stalls the request class of a port and the second its
       data class, and each test checks that stall

.. list-table:: Gate level, older runs on the RTL of commit 3f6944c (main at da606b7) and before
   :header-rows: 1

   * - Run
     - Result
   * - ``make gate-synth SYNTH_THREADS=2`` (8 ports with the 16K-entry
       filter)
     - 1,464,946 cells (275,458 registers), +24 ps by the layout estimate
       (latest path inside a slice, from the filter bank's sub-bank read
       register to a victim-way register) and -316 ps with estimated wires
       (from an ingress's rx registers into its VOQ link registers),
       2.6 GB peak, 13.5 minutes of wall time and 774 CPU seconds with two
       threads on a machine loaded by other runs
   * - ``make gate-test`` (``coh_flows``, seed 11)
     - passed in 7 minutes of wall time (205 CPU seconds, 3.6 GB peak
       resident size by GNU ``time``):
       3,474 cycles, 2,167 messages delivered as the model predicts, 891
       messages made by the switch itself (filtered snoops and the answers
       for excluded agents) matched to the model, none lost, 680 sharer
       invariant checks, and no control output unknown out of reset
   * - ``make gate-test GATE_TEST=coh_capacity GATE_SEED=63``, on the same
       netlist
     - passed in 18 minutes of wall time (803 CPU seconds, 3.6 GB peak
       resident size): 22,512 cycles, 1,930 messages delivered and 949
       made by the switch matched to the model, none lost, 576 sharer
       invariant checks, 55 back-invalidate snoops (8 of them to a line
       that its own sharer was upgrading) with their 55 responses, and no
       control output unknown out of reset
   * - the same two runs on the RTL of commit be3b1cf, before the move of
       the allocator's reservations into ``csw_alloc_reserve`` and the
       wait-queue fix
     - passed with the same test figures: 1,467,206 cells (275,621
       registers), +27 ps by the layout estimate and -325 ps with estimated
       wires, 2.8 GB peak, 5 minutes with three threads
       (``SYNTH_THREADS=3``)
   * - the same two runs on the RTL of commit 43c9278, before the
       allocator and fabric changes
     - passed with the same test figures: 1,475,750 cells (275,477
       registers), +7 ps by the layout estimate and -283 ps with estimated
       wires
   * - earlier run: 8 ports without a filter, RTL of commit 26b0ca9,
       ``smoke`` on seed 11
     - passed: 399,696 cells, 385 cycles, 40 messages delivered as the model
       predicts, none lost, and no control output unknown out of reset

In the passing ``coh_flows`` runs the filter evicted no line, so no
back-invalidate snoop passed through the gates. ``coh_capacity`` fills one
filter set from several agents, so its capacity evictions send
back-invalidate snoops through the gates. The testbench's two ``bind``
probes (the fabric monitor and the filter error probe) find no target in a
netlist and are left out with a warning, so a test that needs them cannot
run at gate level.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate test bugs, one line each, which
are applied only to a copy of the tree. ``dv/mutants/draw.py`` adds rows. It
shuffles the candidate lines of the RTL files it is given with ``shuf`` and a
random source made from a fixed seed, takes half of the rows from control
logic, and picks each fault from a fixed list of operators. For example::

   python3 dv/mutants/draw.py --top-test 'make top-test TEST=random SEED=16 BUILD=min8' \
       rtl/core/csw_ingress*.sv rtl/core/csw_egress*.sv

A row whose unit has its own testbench folder under ``dv/unit/`` is caught by
that unit test, and every other row by the top-level test given.

``dv/mutants/run.py`` first runs each catching test once on an unmutated copy
and stops if one of them fails there. It then copies the tree to
``build/mutants/<id>/`` for each row, applies the fault, checks that the RTL
still compiles and runs the row's test. A row is killed when the test fails,
including by its own cycle watchdog. A build error, a wall-clock time-out or a
test that passes is no kill.

A row that no test can kill stands only in two ways. Its status column
begins with ``equivalent`` when a tool proves the mutated RTL equal to the
original at the outputs its neighbours read, under their contract. The proof
lives beside the table (``dv/mutants/eqy/<id>.sby`` with its miter, or
``<id>.eqy``) and ``dv/mutants/eqy/prove.sh <id>`` runs it on a pristine
and a mutated copy under ``build/eqy/``. Otherwise the
status begins with ``waived`` and gives the reason, and at most two rows of
the whole table may be waived. ``make mutants`` runs every row and the proof
of every equivalent row. It fails on a row that survives without a waiver or
a passing proof, on an equivalent row that its test kills, on a missing or
undecided proof, and on a table with more than two waived rows. It ends with
one line of counts, for example::

   mutants: 38 of 38 rows of the table run: 32 killed, 6 proved equivalent (M03 M07 M11 M14 M21 M30), 0 waived (none), 0 not accepted (none)

``run.py`` prints each row's CPU seconds for its compile check, test and
proof, and a line of totals for each kind of step. ``MUTANT_UNITS`` (unit
names such as ``ingress fab_in``) and ``MUTANT_IDS`` (``M03,M39``) narrow a
run by hand.

.. list-table:: Mutant rows that stand without a kill
   :header-rows: 1

   * - Row
     - Fault
     - Standing
   * - M03
     - reset value of a free egress slot's source field
     - proved equivalent, unbounded at 2 slots and 2 VCs, and to 8 cycles
       after reset at 64 slots
   * - M14
     - a wider cast in the error counter's add
     - proved equivalent by a combinational check of the next state
   * - M21
     - reset value of an empty wait queue's tail
     - proved equivalent, unbounded at the shipped size
   * - M30
     - reset value of a first-stage route register
     - proved equivalent, unbounded at 16 ports, on a miter cut at the
       route register under the ingress's contract that an input streams
       only after its grant (``StreamFollowsGrant``, checked in simulation)
   * - M07
     - reset value of an ingress queue's second-valid flag
     - proved equivalent, unbounded at 16 ports, under the allocator's rule
       that a grant names a queue that offers a head (``GrantOffered``,
       checked in simulation)
   * - M11
     - the header copy written at body-flit slots too
     - proved equivalent, unbounded at 64 slots, on a miter cut at the
       error queue's header copy, under four rules of the ingress that the
       simulator checks in every top-level test
       (``csw_ingress_err_props``): a header is stored only with its flit,
       a job names a slot whose last stored flit is a header, no flit is
       stored into a slot that an error list holds, and a list's next head
       is another slot of that list

The miters of M03, M07, M21 and M14's check hold the pristine and the
mutated module side by side. Those of M11 and M30 are cut at one register
and do not read the mutated file: each holds the unit once and restates the
row's fault at the cut (the two write enables of the header copy, the reset
value of the route register). ``prove.sh`` still applies the row to its copy
and fails when the row no longer applies, but such a miter must follow its
row by hand if the row's line changes.

Table history
~~~~~~~~~~~~~

Rows are added by draws, and their faults are never rewritten. When the RTL around a row's
line moves, the row follows its line. When the logic of a line moves to
another line or file, the row's fault goes to the line that now does that
job, and the row says so. These are the changes since the table began:

* M05 and M09 followed their lines from ``csw_ingress.sv`` into
  ``csw_ingress_buf.sv`` when the buffer was split out, where the flag of
  M05 is the input ``clear_open_i``. M26's line was reformatted. Their
  faults are the same.
* M13 survived its first test, ``err_overflow``, and is killed by
  ``err_capture``, which was written for it. M04 and M10 run in the 8-port
  allocator build only (``UNIT_BUILDS=alloc8``), and M38's build is now
  named ``coherent``.
* The first fabric row drawn as M31 shared its number with a slice-core
  row and was renumbered M35.
* M24 (an ordered departure counted for any message of the entry's class,
  ``csw_order.sv``) left the table before it first ran, when the tracker's
  departure check was rewritten per port. It came back as M39, with the
  same fault on the line that now checks an ordered departure, and is
  killed by the ingress unit tests.
* M29 (the element input's grant taken as from its queue when the queue is
  empty, killed) left when the input buffer was reworked. It came back as
  M40, with the same inverted compare on the line that now decides whether
  the granted queue is empty, and is killed by the fabric unit tests.
* Three rows of the slice core (then M28 to M30, all killed) left the
  table when its arbitrate stage was split out. Their lines counted the
  timeout and release operations in flight by a loop over the pipeline
  stages, which reservation counters had replaced, and they were not
  brought back. The split drew M32 to M34 instead, M31 followed its line,
  and the numbers M28 to M30 went to rows of the fabric.
* M35 followed its line when the first stage's path credits were
  registered where they enter the stage. Its line now decrements the owed
  count by the registered credit, and its fault is the same. M30's line
  moved with the lines above it.
* M03, M21 and M30 were survivors until their proofs closed, and M07 and
  M11 were waived until theirs did. No survivor has left the table.
* Nine killed rows moved to cheaper tests that a run showed to kill them:
  M35 from ``random_heavy`` in pooling to the whole-fabric unit test
  ``fab16_busy`` (assertion ``OwedInRange``), M38 from ``coh_flows`` in
  coherent to ``coh_flows`` in MIN8 (cycle watchdog), M06 from
  ``random_heavy`` to ``err_unroutable`` in MIN8 (the port flit counters),
  M12, M16 and M17 from ``random_heavy`` to the egress unit tests, M18 to
  the ingress unit tests, and M28 and M40 to the fab1 build of the fabric
  unit tests. The proved rows M03 and M30 run the egress unit tests and
  ``fab16_busy``, which drive their units, and keep their proofs.

CI
--

CI runs ``bash .ci/run`` in a fresh clone. The script installs the Debian
packages that the targets use, checks that every tool is on ``PATH``, and
runs ``make lint``, ``make elab`` and ``make formal`` side by side, then
``make test`` once lint has ended, and ``make mutants`` (every row of the
table and its proofs) once the tests have ended, each as a make of its own.
It prints their output once all have ended, then the CPU seconds of each
target and of each test part, the closing count of the tests, the mutant
counts, and its own wall and CPU time. Synthesis, the model checks, the
layout and the gate-level run are not part of CI.

Jobs
~~~~

``make -j`` of elab, ``UNIT_JOBS`` and ``FORMAL_JOBS`` are the core count,
from ``CI_JOBS`` or else ``nproc``. The simulations take their job counts
from the memory that is free when CI starts, because the largest steps are
large. The resident sizes below were sampled every 20 seconds during
``bash .ci/run`` on commit d9a76fe.

.. list-table:: Peak memory of the largest steps
   :header-rows: 1

   * - Step
     - Peak
   * - Verilator's lint pass over pooling, and over coherent
     - 9.5 GB, 3.1 GB
   * - a run in pooling, ``max32`` and ``max32f16``
     - 6.3 GB, 6.4 GB, 5.5 GB
   * - a run in coherent, ``ms16`` and MIN8
     - 3.2 GB, 2.7 GB, 1.2 GB
   * - a C++ compile of a Verilator build
     - 2 GB

The tests wait for lint, which runs its two Verilator passes together
where 16 GB are free. Each top-level part (``dv-test``, ``dv-coh`` and the
coverage runs) then gets half as many simulations at a time as there are
cores, rounded up, but two on two cores, and at most one for every 6 GB
above 8 GB free, which is two a part with 23 GB free. With one a part on
two cores, ``dv-test`` ran its runs (about 2,900 CPU seconds) one after
another and was the longest part by far. Where ``dv-test`` and ``dv-coh`` have four
between them, ``dv-test`` runs three (``DV_RUN_JOBS``) and ``dv-coh`` one
(``DV_COH_RUN_JOBS``). The 32-port batches (pooling, ``max32f16`` and
``max32``) run one at a time across both parts through a lock file, with
one run at a time for every 7 GB above 14 GB free (``DV_BIG_JOBS``, one
with 23 GB free), because three pooling runs beside the ``max32`` run ran
the machine out of memory in a CI run, which killed a run. ``dv-test``
runs pooling first, then ``ms16`` and coherent while ``dv-coh``'s
``max32`` batch holds the lock, and ``max32f16`` last, and ``dv-coh`` runs
coherent first, so that the lock is busy from the start. The C++ compiles of the coverage part take one
job for every 3 GB above 12 GB free (``DV_COMPILE_JOBS``). The mutant rows,
whose runs take at most about 1.2 GB, take half the cores and at least two
(``MUTANT_JOBS``). On two cores the parts share both cores.

The simulator's batch mode builds the testbench again for every run whose
random start state differs. ``dv-test`` and ``dv-coh`` therefore give every
run of one build the same start state, drawn from ``DV_START_SEED`` (1 by
default), and run them as one batch on one build. Each test keeps its own
seed, and a run of a batch is repeated alone by ``make top-test
TEST=<test> SEED=<seed> BUILD=<build> START_SEED=1``.

Budget
~~~~~~

CI must end within 100 minutes on two cores, and aims at half an hour on
this project's 8-core machine. Two cores give 200 CPU minutes in 100
minutes, and the parts do not keep both busy throughout, so the whole run
should stay near 150 CPU minutes. The latest run took 163 (Latest run,
below). The whole list in every build costs several times that, so CI cuts
the work in these ways:

* Nothing runs twice. The 8-port list runs only in the Verilator build of
  the coverage part, and the unit tests that the coverage part runs
  (``fab2_``, ``fab16_`` and 13 of the 17 ``sf8_`` tests) leave the
  simulator's ``unit-test`` there.
* Outside MIN8 the simulator runs a subset in each build, set by the
  ``DV_CI_TESTS_<build>`` lists in ``dv/dv.mk``. A test leaves a build's
  subset when its logic is per port or per unit and MIN8 and another
  build's subset already run it. A test stays where it depends on the
  build's own sizes, measures a target there, or drives a corner case of the
  requirements. The fabric's own tests run in the 16-port multistage build,
  at about a third of the cost of a 32-port run.
* The coverage part's MIN8 build compiles the code that runs every cycle
  with ``-Og`` and the rest without optimization. Without optimization its
  runs took about four times as long. The build took 799 CPU seconds with
  ``-Og`` against 1,254 with ``-O1``, measured at different loads, and its
  96 runs 761 and 765 (``make build/cov/min8/csw_tb`` and ``make
  coverage``, commit f8adfbb and its parent). Every C++ file of that build
  loads a precompiled header of about 9 MB, so the build writes files three
  times larger than the simulation builds (``--output-split 60000``). The
  unit builds, which run a few tests each, stay at ``-O0``.
* Lint runs Verilator without its DFG optimizer (``-fno-dfg``), which took
  about 40% of the pooling pass and only rewrites logic for the C++ model
  that lint never builds. ``make lint-verilator-pooling`` took 498 CPU
  seconds without it against 1,064 with it, measured back to back on a
  quiet machine, and ``make lint-verilator-coherent`` 146 against 306
  (commit 8bb6764 and its parent). The warnings are the same but for the
  synchronized reset, which the pass then reports under the names of its
  ports, and the arbiter's prefix array is split in the waiver file
  (``split_var``), so that Verilator sees no loop through it.
* The 32-port corner's runs outside the filter take the 16K-entry filter
  (``max32f16``), whose sweep after reset is 128 cycles rather than 4,096.
  ``coh_flows`` runs with the 512K-entry filter, so the corner of the
  requirements still gets a filter test at its full size. The corner is the
  only build with four VCs per class, so ``max32f16`` keeps the two tests
  whose checks depend on the VC count, ``multiflit`` (flit contiguity per
  VC) and ``protected_pool`` (the reserved minimum of each VC in the shared
  input buffer). Its reset, ordering and fence tests run in ``ms16``, which
  has the same fabric at about a third of the cost. The sweep after reset
  itself is set by the specification (``SF_ENTRIES / 128`` cycles), and a
  test waits for it only where the specification holds an operation until
  it ends.
* The allocator's random unit tests run a fifth of their traffic cycles at
  32 ports and three tenths at 16 ports with the registered grant, and the
  whole-fabric weights tests draw three random mixes at 16 ports and one at
  32 beside their fixed cases. Each random case still reaches its required
  cover points, and each share is still counted over 2,000 cycles.
* Every mutant row's test is a unit test or an 8-port top-level test that
  kills it, so no row runs a 32-port simulation. A mutant's unit test stops
  after the first of its testbench's builds with a failing test
  (``UNIT_FAIL_FAST``), and a mutant is compiled in MIN8 and pooling only,
  which between them elaborate every unit. The unit tests that passed in
  the same run stand for the baseline runs of the rows' unit-test commands
  (``MUTANT_UNIT_LOGS``), so only the three top-level commands
  (``err_unroutable``, ``err_capture`` and ``coh_flows`` in MIN8) run their
  baselines again. ``make mutants`` took 734 CPU seconds with this table
  against 2,316 with the table of commit d9a76fe, both measured on a loaded
  machine (commit d03a5c9).

Every test keeps its run in ``make dv-test-full``, which runs every test of
the list in every build and must pass before a release. These tests stay in
CI because they measure a target of the requirements or drive one of their
corner cases:

.. list-table::
   :header-rows: 1

   * - Test
     - CI builds
     - Why
   * - ``perf_latency``, ``perf_throughput``
     - coherent, pooling, MIN8
     - latency and throughput targets of both shipped builds
   * - ``perf_fenced``
     - pooling
     - fenced-load target
   * - ``perf_filter_rate``
     - coherent
     - filter rate target
   * - ``coh_capacity``, ``coh_bi_reqfull``, ``coh_zero_credit``
     - coherent, MIN8
     - capacity eviction of the requester's own line, back-invalidation with
       the request VCs full, a snoop copy to a port with no credit
   * - ``coh_snoop_stall``
     - coherent
     - a snoop copy to a port with no snoop credit, ended by the port's
       snoop timer or by the tracker timeout
   * - ``order_pin``, ``route_update``, ``route_write_burst``
     - MIN8, ``order_pin`` also in ``ms16``
     - route-table write to a pinned domain
   * - ``fab_fence_each``, ``fab_fence_stuck``, ``perf_fenced``
     - ``fab_fence_each`` and ``fab_fence_stuck`` in ``ms16``,
       ``perf_fenced`` in pooling
     - a middle element fenced with flits inside (and the whole-fabric unit
       test ``fab16_fence``)

.. list-table:: Tests that CI runs outside MIN8, by build
   :header-rows: 1

   * - Build
     - Part
     - Tests
   * - coherent
     - ``dv-test``
     - ``reg_access``, ``random_heavy``, ``reset_mid``, ``perf_latency``,
       ``perf_throughput``, ``order_random``, ``order_partial_wait``,
       ``order_partial_header``, ``protected_pool``, ``reset_between_edges``,
       ``link_drop_between_edges``, ``class_weights_aged``
   * - coherent
     - ``dv-coh``
     - ``coh_flows``, ``coh_random``, ``coh_capacity``, ``coh_bi_reqfull``,
       ``coh_zero_credit``, ``coh_snoop_stall``, ``coh_late_answer_alias``,
       ``coh_late_snoop_newer_read``, ``perf_filter_rate``,
       ``perf_filter_rate_onesub``
   * - pooling
     - ``dv-test``
     - ``random_heavy``, ``perf_latency``, ``perf_throughput``,
       ``perf_fenced``
   * - ``max32f16``
     - ``dv-test``
     - ``multiflit``, ``protected_pool``
   * - ``max32``
     - ``dv-coh``
     - ``coh_flows``
   * - ``ms16``
     - ``dv-test``
     - ``multiflit``, ``credit_relink``, ``reset_mid``, ``link_reset``,
       ``order_pin``, ``order_full``, ``protected_pool``,
       ``fab_fence_regs``, ``fab_fence_each``, ``fab_fence_stuck``,
       ``fab_all_pairs``, ``fab_blocked_home``, ``fab_blocked_deep``,
       ``fab_fence_cycle``, ``fab_aged_wait``, ``voq_stream``,
       ``fab_input_fanout``, ``fab_reset_midflow``, ``fab_timeout_grant``,
       ``route_reset``, ``egr_class_weights``, ``fab_aged_class``,
       ``fab_hold_request``, ``fab_class_weights``

.. list-table:: Tests that CI leaves out, by build
   :header-rows: 1

   * - Build
     - Left out of CI
     - Reason
   * - MIN8
     - none (whole list in Verilator, in the coverage part)
     -
   * - coherent
     - ``reset_start``, ``smoke``, ``sweep``, ``multiflit``,
       ``back_to_back``, ``random``, ``credit_spend``, ``credit_relink``,
       ``route_update``, ``link_reset`` (three seeds), the seven
       ``err_`` tests, ``devices``, ``reset_first``, ``link_stagger``,
       ``link_cut_queued``, ``contiguity``, ``perf_throughput_single``,
       ``order_pin``, ``order_full``, ``order_timeout``, ``order_link_cut``,
       ``order_reset``, ``order_held_read``, ``order_credit_stall``,
       ``order_class_stall``, ``route_write_burst``, ``route_reset``,
       ``timeout_read_ahead``, ``voq_stream``, ``protected_pool_stall``,
       ``stall_slow_partner``, ``stall_live_partner``, ``egr_credit_edge``,
       ``fab_input_fanout``, ``fab_input_fanout_classes``,
       ``fab_reset_midflow``, ``latency_lengths``, ``link_cut_queued``,
       ``egr_class_weights``, ``fab_aged_class``, ``fab_hold_request``,
       ``fab_class_weights``, ``class_weights_random``,
       ``class_weights_large``, ``class_weights_aged_low``, ``coh_broadcast``,
       ``coh_timeout``, ``coh_reset``, ``coh_regs``, ``coh_ecc``,
       ``coh_init_buffered``, ``coh_rsp_backpressure``, the
       nine ``coh_`` cases of the protocol models, ``perf_coh_latency``,
       ``perf_filter_rate_nosharer``
     - per-port error, register, reset, credit and ordering logic, the
       per-slice timeout and ECC logic, and the protocol-model cases, which
       MIN8 runs whole at one VC per class (``link_reset`` with 13 seeds,
       and also in ``ms16``); 512-bit messages of many flits run in ``ms16``
       and ``max32f16``; ``random_heavy``,
       ``order_random``, ``coh_random`` and the corner-case tests stay. The
       figures of ``perf_throughput_single``, ``perf_coh_latency`` and
       ``perf_filter_rate_nosharer`` have no target and are measured by
       ``make dv-perf``
   * - pooling
     - the register, error-logging and device tests, ``reset_start``,
       ``smoke``, ``sweep``, ``multiflit``, ``back_to_back``, ``random``,
       ``credit_spend``, ``credit_relink``, ``route_update``, ``reset_mid``,
       ``reset_first``, ``link_reset``, ``link_stagger``, ``contiguity``,
       the six ``order_`` tests, ``protected_pool``, ``fab_fence_regs``,
       ``fab_fence_each``, ``fab_fence_stuck``, ``fab_all_pairs``,
       ``fab_blocked_home``, ``fab_blocked_deep``, ``fab_fence_cycle``,
       ``order_credit_stall``, ``order_class_stall``, ``route_write_burst``,
       ``fab_aged_wait``, ``order_partial_header``, ``route_reset``,
       ``voq_stream``, ``fab_input_fanout``, ``fab_input_fanout_classes``,
       ``fab_reset_midflow``, ``fab_timeout_grant``, ``latency_lengths``,
       ``egr_class_weights``, ``fab_aged_class``, ``fab_hold_request``,
       ``fab_class_weights``, ``class_weights_random``,
       ``class_weights_large``, ``class_weights_aged``,
       ``class_weights_aged_low``
     - a pooling run costs about three 16-port multistage runs, so the
       fabric, reset, ordering and pool tests run in ``ms16`` and
       ``max32f16`` and the per-port tests in MIN8; pooling keeps its
       targets and random traffic, and ``perf_fenced`` fences a middle
       element under load. ``fab_blocked_home`` passes here (0.72) and
       runs in CI in ``ms16``, as do ``fab_aged_wait``,
       ``egr_class_weights`` and ``fab_aged_class``
   * - ``max32``
     - every test but ``coh_flows``; of the rest, ``multiflit`` and
       ``protected_pool`` run in ``max32f16``
     - the 512K-entry filter's sweep; the coherence tests run in coherent
       and MIN8, and ``perf_filter_rate`` in coherent.
       ``reset_mid``, ``order_full`` and ``fab_fence_each`` (about 220,
       210 and 260 CPU seconds in ``max32f16`` in an earlier CI run) take no
       step of their own that depends on the VC count, and run in ``ms16``
       (about 90, 30 and 90), where ``fab_fence_each`` fences both middle
       elements in turn; ``perf_fenced`` fences one of the pooling build's
       four middle elements under load.
       ``random_heavy`` took 426 CPU seconds in ``max32f16`` (68,233
       messages), so random traffic with backpressure runs in pooling at 32
       ports and in MIN8 and coherent
   * - ``ms16``
     - the register, error-logging and device tests, ``reset_start``,
       ``smoke``, ``sweep``, ``back_to_back``, ``random``, ``random_heavy``,
       ``credit_spend``, ``route_update``, ``reset_first``, ``link_stagger``,
       ``contiguity``, ``perf_latency``, ``perf_throughput``,
       ``perf_fenced``, ``order_timeout``, ``order_link_cut``,
       ``order_reset``, ``order_random``, ``fab_input_fanout_classes``,
       ``latency_lengths``, ``egr_credit_edge``, ``stall_live_partner``,
       ``class_weights_random``, ``class_weights_large``,
       ``class_weights_aged``, ``class_weights_aged_low``
     - per-port logic that MIN8 runs; the 16-port multistage build has no
       target of its own, and pooling runs the fabric's figures. The
       fan-out test with two classes and the latency of every length run
       in MIN8, and their fabric part is the single-class fan-out's.
       ``class_weights_random`` (27,142 cycles, the longest run but one)
       runs in MIN8, and in the fabric ``fab_class_weights`` runs here and
       the whole-fabric unit tests ``fab16_weights`` and ``fab32_weights``
       draw random mixes of their own. The three tests of heavy weights
       (``class_weights_large``, ``class_weights_aged`` and
       ``class_weights_aged_low``, 54,000 to 136,000 cycles) run in MIN8,
       ``class_weights_aged`` also in coherent, and the whole-fabric unit
       test ``fab16_weights_aged`` has heads age between their turns

New tests of the fabric belong in the ``ms16`` subset, new filter-rate
figures with a target in coherent, and new per-port, ordering and
coherence cases in MIN8, which runs the whole list. The ``perf_filter_``
tests run in ``dv-coh``, not in ``dv-test``.

Latest run
~~~~~~~~~~

``bash .ci/run`` ran in a fresh clone of commit 6f68d2f with an empty
``HOME``, with nothing else running on this project's 8-core, 23 GB
machine. It passed in 2,237 s of wall time (37 minutes) and 8,170 CPU
seconds (136 minutes), with 294 tests passed and 0 failed, 26 proofs, and
38 of 38 mutant rows killed or proved. The same run on commit 1a12287,
before the heavy-weight tests, passed in 3,058 s and 9,758 CPU seconds, so
most of the difference is the simulator's own spread. The same run on
commit d9a76fe,
before the cuts of the Budget section and the lock of the 32-port batches,
passed in 3,819 s and 12,842 CPU seconds. An earlier run of that commit ran
the machine out of memory, which killed ``coh_flows`` in ``max32``.

A whole ``bash .ci/run`` of commit 8e1b066 pinned to two cores (``taskset``,
with the two jobs that ``nproc`` then gives) ended lint, elab and the proofs
in 13 minutes. It was stopped 52 minutes into ``make test``, where
``dv-test``, with one simulation at a time, had only reached its second
build, so the run was on course to pass 100 minutes. ``make test`` of commit
2c66f57, which runs two simulations a part on two cores, then ran alone
pinned to two cores with the job counts of ``.ci/run``: its pooling batch of
four runs took 50 minutes, and 72 minutes in the coverage
part and ``dv-coh`` had ended and ``dv-test`` was on its coherent batch,
with its ``max32f16`` batch (363 CPU seconds on eight cores) still to run,
when it was stopped at the session's end. With lint's 13 minutes, the rest
of ``dv-test`` and about 7 minutes for the mutant rows (790 CPU seconds on
eight cores), a whole two-core run would take about 105 minutes, over the
100 allowed. This is an estimate: no whole two-core run of commit 6f68d2f
was made. Each pooling run got about a third of a core beside the other
parts, so the 32-port batches, one at a time through their lock (about 1,600
CPU seconds), are the longest stretch on two cores.

.. list-table:: CPU seconds of the quiet 8-core runs
   :header-rows: 1

   * - Part
     - d9a76fe
     - 1a12287
     - 6f68d2f
     - Contents
   * - ``make lint``
     - 1,480
     - 748
     - 604
     - Verilator on coherent and pooling, slang on four builds
   * - ``make elab``
     - 33
     - 43
     - 32
     - four builds
   * - ``make formal``
     - 628
     - 706
     - 577
     - 26 proofs
   * - ``unit-test``
     - 1,098
     - 752
     - 604
     - the unit tests but those left to the coverage part
   * - ``dv-test``
     - 3,253
     - 2,882
     - 2,463
     - pooling (4 runs, 738), ``ms16`` (24, 800), coherent (13, 634),
       ``max32f16`` (2, 286) on 6f68d2f
   * - ``dv-coh``
     - 958
     - 1,013
     - 749
     - coherent (10 runs, 481) and ``coh_flows`` in ``max32`` (266) on
       6f68d2f
   * - coverage
     - 2,892
     - 2,817
     - 2,400
     - four Verilator builds, 98 MIN8 runs (762) and 23 unit testbench
       runs (141) on 6f68d2f
   * - ``make mutants``
     - 2,499
     - 790
     - 735
     - 38 rows, four at a time, and the proofs of the six equivalent rows

The MIN8 runs of the coverage part took 774 CPU seconds on d9a76fe (96
runs) with the per-cycle code at ``-O1``, and 1,075 on 1a12287 (96 runs)
and 762 on 6f68d2f (98 runs, three of them 54,000 to 136,000 cycles long)
at ``-Og``. The two settings were not measured side by side in one run. The CPU time of one run
in the simulator also varies by up to about 2.4 times between identical
runs on a loaded machine, so each figure above is a guide rather than a
budget.
