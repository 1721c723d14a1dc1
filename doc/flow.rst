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
       with one closing count
     - ``build/test/``
   * - ``make coverage``
     - line, branch and cover-point coverage from the Verilator build of
       MIN8 and three unit testbenches (``dv/README.rst``, Coverage)
     - ``build/cov/``
   * - ``make formal``
     - SymbiYosys proofs of units at small sizes (``dv/formal/README.rst``)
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
     - the mutant table rows of the units in ``MUTANT_UNITS``
     - ``build/mutants/``
   * - ``make dv-seeds``
     - top-level tests over a range of seeds in the simulator, outside CI,
       with the failing seeds per test and build (``dv/README.rst``,
       Running)
     - ``build/dv/seeds/``
   * - ``make check-tools``
     - fails when a tool that the targets call is not on ``PATH``
     -

The test, model and top-level targets come from make fragments
(``dv/dv.mk``, ``dv/unit/unit.mk`` and ``model/model.mk``). When a fragment is
missing, its targets fail and name the file.

Builds
------

Lint runs on four builds and elab on the first two.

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
so ``make lint`` lints MAX32 with slang alone. The shipped builds and MIN8
get both linters. ``make lint LINT_POOLING=0`` leaves the pooling build out
of a quick local lint and says so.

Lint waivers are kept in ``lint/waivers.vlt``, one rule to a line and each
with its reason. Slang runs with its default warnings, and any warning fails.

Tests
-----

``make test`` runs four parts side by side and prints each part's log once
all have ended:

* ``unit-test``, the unit testbenches in the team simulator, each
  testbench's tests as one batch that builds it once;
* ``dv-test``, the top-level test list in the simulator, in coherent,
  pooling, MAX32 and 16 ports with the multistage fabric, with the subsets
  given under CI below (run alone, it also takes MIN8);
* ``dv-coh``, the coherence tests in coherent and MAX32 (alone, also MIN8);
* ``coverage``, which builds the top-level testbench in Verilator for MIN8
  with its filter and runs that build's whole list there, coherence tests
  included, so the Verilator build stays in working order.

Each part must end with a line such as ``12 passed, 0 failed`` and must exit
non-zero only when a test outside its known-issues list fails. ``make test``
then prints the sum as its last line. It fails when a part fails, prints no
count, or counts no test at all.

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

The copies carry the ``dont_touch`` attribute, because synthesis would
otherwise merge registers that always hold the same value. They add
6,144 credit registers to the coherent build and 24,576 to the pooling
build, which the register counts below include.

Results
~~~~~~~

.. list-table:: ``make synth``, slow corner, 2.5 ns
   :header-rows: 1

   * - Figure
     - coherent
     - pooling
   * - RTL measured
     - commit f16a4d9, with the register copies and the registered aged
       flag
     - commit c92b6b2, before the register copies and the registered aged
       flag
   * - cells (registers)
     - 2,638,348 (425,654)
     - 5,398,232 (792,674)
   * - cell and macro area
     - 812,283 um\ :sup:`2`
     - 885,790 um\ :sup:`2`
   * - setup slack by the layout estimate
     - -146 ps, from a buffer-credit register of the allocator through the
       grant into the ingress queues, over the ingress border
     - -133 ps, from the ingress's age-limit register through a queue's
       aged flag to the offer at the ingress border (``alloc_req_o``)
   * - setup slack with estimated wires
     - -654 ps, from a buffer-credit register of the allocator into an
       ingress's read bookkeeping
     - -993 ps, from a route-table entry register, which every ingress
       reads, into an ingress queue
   * - peak memory, wall time
     - 3.9 GB, 35 minutes on the shared 8-core machine with four threads
     - 3.4 GB, 73 minutes (48 CPU minutes) on the shared 8-core machine
       with four threads

Both builds still miss 2.5 ns by the layout estimate, and ``make synth``
fails on that. In the coherent build the age-limit path of the previous
run (-157 ps) is gone, and the worst path now runs from the allocator's
buffer credit through its grant into the ingress (``alloc_gnt_i``), which
synthesis gives a guessed share of the period at the ingress border. Of the
63,354 endpoints that fail with estimated wires, 51,658 are in ingresses,
11,275 in egresses, 414 in the allocator and 7 in the slices, and 50,404 of
their worst paths start in the allocator, 8,170 in egresses and 3,105 in
the crossbar. The previous run, on the RTL of an earlier landing,
gave 2,608,292 cells, -157 ps and -731 ps.

With more than 4 million cells the layout estimate of the pooling build
does not time the paths that cross a border between units built apart, so
its slack is that of the worst path inside a unit. Its per-module estimate
(``estimate.rpt``) shows two border paths of the top that miss by more than
the rest: the age-limit register of the register block into the age input
of a middle fabric element (-34 ps), and an element's output register into
the egress flit input (-26 ps). Both inputs are read deep in the receiving
unit, so the border leaves them about 120 ps after the clock edge.

The pooling figure was measured before two changes that address its worst
path and the fan-out of the published credit. The aged flag of each ingress
queue is now a register of its own, compared on the next age, so the offer
to the allocator leaves from registers only. A new age limit therefore
takes effect a cycle later than before.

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

Neither unit misses 2.5 ns by the layout estimate any more. The egress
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
Every port except the clock and the reset has separate minimum and maximum
delays (50 ps and a fifth of the period), and the reset has a false path
because it is released through the reset synchronizer. The same file
constrains a unit that is laid out alone, so its ports are timed as if they
were ports of the switch.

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
   setup and hold slack at each corner from the extracted parasitics;
#. the equivalence checker, which proves the routed netlist (without fill,
   tap and decap cells) equal to the module's RTL.

A unit passes when every net is routed, there is no DRC marker, no slack is
negative at either corner and the proof holds. A figure that is missing
fails the unit. ``make pnr-<module>`` runs one unit, and ``make pnr`` runs
them all and fails if one does not pass. ``build/pnr/summary.rpt`` has one
line per unit: module, parameters, cells after synthesis, unrouted nets,
DRC markers, setup and hold slack at WC, the same at BC, the equivalence
result and the verdict. The flow runs with three threads
(``PNR_THREADS``).

The coherent build, at 2.4 million cells, is far too large to lay out whole
here, so the units are laid out one by one. A unit with more than 40,000
cells is laid out at reduced parameters or as its parts. Two settings differ
from the flow's defaults, and both hold for every unit:

* Pins take every track (``PLACE_PINS_ARGS``). Several units have more port
  bits than the perimeter of a die sized by their logic has places for at
  every second track. Where even that is too few, the unit gets a lower
  core utilization (``<module>_PNR_UTILIZATION``). The egress and the
  ingress VOQ get one too, to leave room for their hold buffers.
* Hold is repaired once more after the clock tree (``syn/post_cts.tcl``),
  with no cap on the number of buffers. A unit alone has its inputs timed
  from the clock source while its registers and macro pins sit behind the
  clock tree, about 100 ps later, so every input bit of a wide RAM write
  port needs a hold buffer, far more than the flow's own pass allows.

.. list-table:: ``make pnr-<module>``, 2.5 ns, WC and BC corners
   :header-rows: 1

   * - Module
     - Parameters
     - Cells
     - Unrouted
     - DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Equivalence
   * - ``csw_egress_buf``
     - coherent
     - 5,005
     - 0
     - 0
     - +1,061 ps
     - +80 ps
     - +1,558 ps
     - +29 ps
     - proved
   * - ``csw_order``
     - coherent
     - 2,661
     - 0
     - 0
     - +946 ps
     - +39 ps
     - +1,236 ps
     - +37 ps
     - proved
   * - ``csw_regs``
     - coherent
     - 8,108
     - 0
     - 0
     - +1,282 ps
     - +44 ps
     - +1,393 ps
     - +34 ps
     - proved
   * - ``csw_egress_gen``
     - coherent
     - 11,352
     - 0
     - 0
     - +399 ps
     - +49 ps
     - +969 ps
     - +29 ps
     - proved
   * - ``csw_snp_mcast``
     - coherent
     - 30,731
     - not reached
     - 889
     - not reached
     - not reached
     - not reached
     - not reached
     - not run
   * - ``csw_egress``
     - coherent
     - 22,533
     - 0
     - 0
     - +194 ps
     - +63 ps
     - +1,145 ps
     - +30 ps
     - proved
   * - ``csw_err``
     - coherent
     - 9,044
     - 0
     - 0
     - +972 ps
     - +66 ps
     - +1,518 ps
     - +38 ps
     - proved
   * - ``csw_ingress_voq``
     - coherent
     - 25,465
     - 0
     - 0
     - +781 ps
     - +90 ps
     - +1,159 ps
     - +45 ps
     - proved
   * - ``csw_ingress_rx``
     - coherent
     - 1,732
     - 0
     - 0
     - +893 ps
     - +37 ps
     - +1,207 ps
     - +36 ps
     - proved
   * - ``csw_ingress_credit``
     - coherent
     - 1,390
     - 0
     - 0
     - +1,154 ps
     - +41 ps
     - +1,331 ps
     - +38 ps
     - proved
   * - ``csw_ingress_err``
     - coherent
     - 3,789
     - 0
     - 0
     - +1,261 ps
     - +49 ps
     - +1,390 ps
     - +25 ps
     - proved
   * - ``csw_route_compute``
     - coherent
     - 1,563
     - 0
     - 0
     - +159 ps
     - +248 ps
     - +855 ps
     - +174 ps
     - proved
   * - ``csw_order_route``
     - FILTER=1
     - 5,919
     - 0
     - 0
     - +650 ps
     - +70 ps
     - +1,085 ps
     - +42 ps
     - proved
   * - ``csw_route_table``
     - coherent
     - 4,769
     - 0
     - 0
     - +1,732 ps
     - +39 ps
     - +1,861 ps
     - +28 ps
     - proved
   * - ``csw_alloc``
     - NUM_IN=8, NUM_OUT=8
     - 13,360
     - 0
     - 0
     - +244 ps
     - +80 ps
     - +896 ps
     - +38 ps
     - proved
   * - ``csw_slice_arb``
     - coherent
     - 960
     - 0
     - 0
     - +679 ps
     - +57 ps
     - +1,104 ps
     - +44 ps
     - proved
   * - ``csw_sf_check``
     - coherent
     - 1,768
     - 0
     - 0
     - +236 ps
     - +146 ps
     - +892 ps
     - +123 ps
     - proved
   * - ``csw_slice_decide``
     - coherent
     - 3,142
     - 0
     - 0
     - +393 ps
     - +100 ps
     - +966 ps
     - +100 ps
     - proved

The units were laid out from the RTL of commit 74e3b80, one after another
with three threads, while other work loaded the machine. Later changes to
the ingress, the allocator and the slices have not been laid out again. A small unit took four
to six minutes, synthesis and the equivalence check included. The first
equivalence run of ``csw_route_compute``, which has no registers, stopped
because its job named a clock. The script was corrected and run again on
the same routed netlist, and its row gives that result.

One unit does not pass. ``csw_snp_mcast`` is left with 889 DRC markers by
the detailed router (shorts and spacing, nearly all on M4), all along the
pin edges of its three ``fakeregfile_128x64`` macros. The macro placer put two of them with
their pin edges facing each other across a channel of about 7 um.
Extraction then stops on the shorts, so no slack was read. A wider macro
halo, or a placement that turns every pin edge towards the logic, is the
next thing to try.

The egress at the default 40 percent utilization failed global routing with
congestion, because hold repair had added 18,894 buffers to its 22,533
cells. At 25 percent it passes with 17,011 hold buffers. Its setup path
from ``link_up_i``, which misses by 466 ps in synthesis alone, meets after
the flow's timing repair.

The hold buffers at the inputs come from the constraints rather than the
logic. Inside the switch these inputs come from registers on the same clock
tree, so they change well after the clock source edge. Timing the port
delays of a unit laid out alone against a virtual clock whose source
latency is the tree's insertion delay would model that, and is not done
yet.

Not laid out yet: the filter bank ``csw_sf_bank`` (8,943 cells and 32
``fakeram7_256x256``) and the crossbar at 8 ports are in ``PNR_BLOCKS`` but
were not reached in this session. The tracker ``csw_trk`` (139,504 cells at
the coherent build's parameters), ``csw_coh_net`` (87,821 cells, 49,042 at 8
ports), the multistage fabric (``csw_fab_elem`` alone has 182,627 cells in
the pooling build), the ingress's decode stage, filter port and the
arbiters between its parts, and the two builds as wholes are not in the
list.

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

.. list-table:: Gate level
   :header-rows: 1

   * - Run
     - Result
   * - ``make gate-synth`` (8 ports with the filter)
     - not finished: stopped after 19 minutes in its optimization step, to
       leave the machine to the coherent build's synthesis
   * - ``make gate-test`` (``coh_flows``, seed 11)
     - not run, since there is no netlist
   * - earlier run: 8 ports without a filter, RTL of commit 26b0ca9,
       ``smoke`` on seed 11
     - passed: 399,696 cells, 385 cycles, 40 messages delivered as the model
       predicts, none lost, and no control output unknown out of reset

No build with a filter and no coherent traffic has passed at gate level
yet.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate test bugs, one line each, which
are applied only to a copy of the tree. ``dv/mutants/draw.py`` adds rows. It
shuffles the candidate lines of the RTL files it is given with ``shuf`` and a
random source made from a fixed seed, takes half of the rows from control
logic, and picks each fault from a fixed list of operators. For example::

   python3 dv/mutants/draw.py --top-test 'make dv-team-sim TEST=random SEED=16' \
       rtl/core/csw_ingress*.sv rtl/core/csw_egress*.sv

A row whose unit has its own testbench folder under ``dv/unit/`` is caught by
that unit test, and every other row by the top-level test given.

``dv/mutants/run.py`` first runs each catching test once on an unmutated copy
and stops if one of them fails there. It then copies the tree to
``build/mutants/<id>/`` for each row, applies the fault, checks that the RTL
still compiles and runs the row's test. A row is killed when the test fails,
including by its own cycle watchdog. A build error, a wall-clock time-out or a
test that passes is no kill. The run fails on such a row unless its status
column begins with ``waived`` or ``equivalent``, followed by the reason or the
proof. ``make mutants`` runs the rows of the units listed in ``MUTANT_UNITS``,
which grows as each unit's tests first pass.

CI
--

CI runs ``bash .ci/run`` in a fresh clone. The script installs the Debian
packages that the targets use, checks that every tool is on ``PATH``, and
runs ``make lint elab test formal`` side by side, with each target's output
printed whole when it ends. ``make test`` runs four parts side by side: the
unit tests, the top-level list in the simulator (``dv-test`` and
``dv-coh``) in coherent, pooling, MAX32 and the 16-port multistage build, and
``make coverage``, whose Verilator build of MIN8 runs that build's whole list.
The script then runs ``make mutants`` for the units of ``MUTANT_UNITS`` and
prints the closing count of the tests last, and its own wall and CPU time.
``make -j``, ``DV_COMPILE_JOBS``, ``UNIT_JOBS``, ``FORMAL_JOBS`` and
``MUTANT_JOBS`` are the machine's core count from ``nproc``. Each top-level
part runs half as many simulations at a time, and fewer where the free
memory is short, at 3 GB a run above 8 GB kept free. Synthesis, the model
checks, the layout and the gate-level run are not part of CI.

CI must end within an hour on two cores, which leaves about 110 CPU minutes
for the whole run. The whole list in every build costs several times that,
so outside MIN8 the simulator runs a subset in each build, set by the
``DV_CI_TESTS_<build>`` lists in ``dv/dv.mk``. A test leaves a build's
subset when its logic is per port or per unit and MIN8 in Verilator and
another build's subset already run it. A test stays where it depends on the
build's own sizes or measures a target there. ``make dv-test-full`` runs
every test in every build and must pass before a release.

.. list-table:: Tests that CI leaves out, by build
   :header-rows: 1

   * - Build
     - Left out of CI
     - Reason
   * - MIN8
     - none (whole list in Verilator, in the coverage part)
     -
   * - coherent
     - ``reset_start``, ``sweep``, ``back_to_back``, ``random``,
       ``credit_spend``, ``err_unroutable``, ``err_timeout``,
       ``err_no_credit``, ``err_overflow``, ``err_capture``,
       ``err_malformed``, ``devices``, ``reset_first``, ``link_stagger``,
       ``perf_throughput_single``, ``route_update``, ``order_pin``,
       ``order_full``, ``order_timeout``, ``order_link_cut``,
       ``order_reset``, ``order_held_read``, ``link_cut_queued``,
       ``coh_broadcast``, ``coh_reset``, ``coh_regs``, the ten ``coh_``
       cases of the protocol models, ``perf_coh_latency``,
       ``perf_filter_rate_nosharer``
     - per-port error, register, reset and ordering logic, and the
       protocol-model cases, which MIN8 runs whole; ``random_heavy``,
       ``order_random`` and ``coh_random`` stay; the figures of
       ``perf_throughput_single``, ``perf_coh_latency`` and
       ``perf_filter_rate_nosharer`` are measured by ``make dv-perf``
   * - pooling
     - the register, error-logging and device tests, ``smoke``, ``sweep``,
       ``back_to_back``, ``random``, ``credit_spend``, ``route_update``,
       ``reset_start``, ``reset_first``, ``link_stagger``, ``contiguity``,
       ``order_timeout``, ``order_link_cut``, ``order_reset``,
       ``order_random``, ``fab_fence_regs``
     - per-port logic that MIN8 and coherent run; ``smoke`` and
       ``fab_fence_regs`` run in the 16-port multistage build
   * - MAX32
     - all but ``multiflit``, ``random_heavy``, ``reset_mid``,
       ``order_full``, ``protected_pool``, ``fab_fence_each`` and
       ``coh_flows``
     - a run costs about 150 CPU seconds (``multiflit``), and the 512K-entry
       filter sweeps for about 4,100 cycles after every reset
   * - 16-port multistage
     - all but ``smoke``, ``multiflit``, ``order_pin``, ``link_reset``,
       ``protected_pool``, the fence tests, ``fab_all_pairs``,
       ``fab_blocked_home`` and ``perf_latency``
     - the pooling subset runs the same fabric at 32 ports

