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
       MIN8 and two unit testbenches (``dv/README.rst``, Coverage)
     - ``build/cov/``
   * - ``make formal``
     - SymbiYosys proofs of units at small sizes (``dv/formal/README.rst``)
     - ``build/formal/``
   * - ``make compile``
     - the simulator compiles the RTL of each lint build
     - ``build/compile/``
   * - ``make synth``
     - full-size synthesis of ``csw_coherent`` at the slow corner
     - ``build/synth/``
   * - ``make model``
     - the Murphi protocol models
     - set by ``model/model.mk``
   * - ``make pnr``, ``make gate-synth``, ``make gate-test``
     - layout of units, and the gate-level run (sections below)
     - ``build/pnr/`` and the gate-level folder
   * - ``make mutants``
     - the mutant table rows of the units in ``MUTANT_UNITS``
     - ``build/mutants/``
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

``make synth`` maps ``csw_coherent`` onto the ASAP7 slow-corner (SS, RVT)
libraries, with the RAM macros of ``syn/macros.mk`` as library cells, at the
2.5 ns clock of ``syn/csw.sdc``. Its reports in ``build/synth/`` give the cell
count, the worst setup slack and the worst paths. The target needs
``FLOW_HOME`` to point at OpenROAD-flow-scripts, because the libraries are
taken from its ASAP7 platform. It is not part of CI.

Built flat, the whole build with its four slices and their SRAM macros ran
out of memory after 13 minutes. ``syn/syn.mk`` therefore has the ingress,
egress and slice modules built apart (``SYNTH_KEEP``), each with the ports
of its text, and the top is built around them. Each ingress and egress has
its own port number, so every instance is still built, but one at a time.
The run then peaks at 3.7 GB. Synthesis does not optimize across these
borders, and it gives each side a guessed share of the period, so a path
that crosses one reads longer than in a flat build.

The figures below were taken on the RTL of the landing that adds this
sentence, with three synthesis threads. The run before the last timing
changes of the ingress, egress, allocator and slices gave 2,421,694 cells,
-217 ps by the layout estimate and -1,329 ps with estimated wires.

.. list-table:: ``make synth``, coherent build, slow corner, 2.5 ns
   :header-rows: 1

   * - Figure
     - Value
   * - cells (registers)
     - 2,608,292 (418,839)
   * - cell and macro area
     - 806,698 um\ :sup:`2`
   * - one slice
     - 32 ``fakeram7_256x256``, 8 ``fakeregfile_128x64`` and
       3 ``fakeregfile_64x64`` macros, 121,330 um\ :sup:`2`
   * - setup slack by the layout estimate
     - -157 ps (the ingress's age-limit register into its queue ages, over
       the borders of the modules built apart)
   * - worst setup slack with estimated wires
     - -731 ps (a ``link_up`` register, fan-out 119 before repair, into the
       ingress queues)
   * - failing endpoints with estimated wires
     - 63,811 ingress, 10,762 egress, 380 allocator, 15 slices
   * - peak memory, wall time
     - 3.9 GB, 12 minutes on the 8-core machine

The layout estimate counts wires, the clock tree and port buffers. The
slack with estimated wires uses ideal clocks and wire loads by fan-out,
before any repair, so it is the more pessimistic of the two. Both miss
2.5 ns, and the failing paths are listed as known issues.

``make synth SYNTH_TOP=<module>`` synthesizes one module at its default
parameters, which are the coherent build's, into ``build/synth-<module>/``.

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
negative at either corner and the proof holds. ``syn/pnr_summary.py`` reads
the reports of a unit and writes its line of ``build/pnr/summary.rpt``:
module, parameters, cells after synthesis, unrouted nets, DRC markers, setup
and hold slack at WC, the same at BC, the equivalence result, the last
commit of ``rtl/`` and the verdict. A figure that is missing fails the unit.
``make pnr-<module>`` runs one unit, and ``make pnr`` runs them all, prints
the summary as the table below (``syn/pnr_summary.py --table``, into
``build/pnr/summary.rst``) and fails if a unit does not pass. The flow runs
with three threads (``PNR_THREADS``).

Sizes
~~~~~

The coherent build, at 2.4 million cells, is far too large to lay out whole
here, so the units are laid out one by one at the coherent build's
parameters. A unit with more than 40,000 cells is laid out at smaller values
of its own parameters, or as its parts:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at the coherent build's size
     - Laid out as
   * - ``csw_alloc``
     - 47,945
     - ``NUM_IN=8``, ``NUM_OUT=8`` (15,636 cells)
   * - ``csw_xbar``
     - 77,801
     - ``NUM_IN=8``, ``NUM_OUT=8`` (25,535 cells)
   * - ``csw_coh_net``
     - 87,821 (47,227 at 8 ports with one VC per class)
     - ``NUM_PORTS=4``, ``VCS_PER_CLASS=1`` (35,357 cells)
   * - ``csw_ingress``
     - 51,440
     - its parts: ``csw_ingress_rx``, ``csw_ingress_decode`` (with
       ``FILTER=1``), ``csw_ingress_credit``, ``csw_ingress_err``,
       ``csw_ingress_coh``, ``csw_ingress_voq``, ``csw_route_compute``,
       ``csw_order_route`` (with ``FILTER=1``), ``csw_order`` and
       ``csw_order_queue``
   * - ``csw_slice_core``
     - 164,268 with a 16K-entry filter
     - its parts: ``csw_slice_arb``, ``csw_sf_check``, ``csw_slice_decide``,
       ``csw_trk_pend``, ``csw_sf_bank`` and ``csw_trk``
   * - ``csw_trk``
     - 139,504
     - whole, since its 192 entries are a constant of the package and no
       parameter of the module makes it smaller (``NUM_AGENTS=4`` gives
       144,536)
   * - ``csw_fab_elem``
     - 181,738 in the pooling build with one VC per class
     - its part ``csw_fab_in`` (18,391 cells, pooling size)

Floorplan and constraints
~~~~~~~~~~~~~~~~~~~~~~~~~

Four settings differ from the flow's defaults:

* Pins take every track (``PLACE_PINS_ARGS``). Several units have more port
  bits than the perimeter of a die sized by their logic has places for at
  every second track. Where even that is too few, the unit gets a lower
  core utilization (``<module>_PNR_UTILIZATION``). The egress and the
  ingress VOQ get one too, to leave room for their hold buffers.
* Units with register-file macros (``csw_snp_mcast``, ``csw_trk``,
  ``csw_trk_pend`` and ``csw_ingress_coh``) have their macros placed by
  ``syn/macro_edges.tcl`` instead of the macro placer
  (``MACRO_PLACEMENT_TCL``), with rows kept 4 um from each macro
  (``MACRO_ROWS_HALO_X``). The macros are stacked against the left and right
  core edges, each turned so that its pin edge faces the logic, on a 2.16 um
  grid that puts every pin on an M4 track.
* The ports are timed against a virtual clock ``clk_port`` whose source
  latency (80 ps) stands for the clock tree behind the registers that drive
  and read them, and ``clk`` carries the same latency as its ideal estimate
  until the tree is built. The reason is written in ``syn/csw.sdc``. The
  minimum port delay stays 50 ps and the maximum a fifth of the period.
* Hold is repaired once more after the clock tree (``syn/post_cts.tcl``),
  with no cap on the number of buffers. The smallest units' trees are about
  as deep as the port clock's latency (79 to 85 ps), but the snoop multicast
  engine's is 200 ps, so its inputs still need 1,484 hold buffers.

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
lines of the units below. Every unit was laid out from the RTL of commit
c92b6b2 (column RTL), one unit at a time, or two units under 10,000 cells
side by side, with three threads each, on a machine shared with other work.
A unit took 5 to 20 minutes with its synthesis and equivalence check, and
the snoop multicast engine about 25.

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
     - Verdict
     - RTL
   * - ``csw_snp_mcast``
     - coherent
     - 33,973
     - 0
     - 0
     - +526 ps
     - +70 ps
     - +1,556 ps
     - +15 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_order``
     - coherent
     - 2,668
     - 0
     - 0
     - +959 ps
     - +81 ps
     - +1,241 ps
     - +44 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_order_queue``
     - coherent
     - 1,637
     - 0
     - 0
     - +1,114 ps
     - +99 ps
     - +1,402 ps
     - +52 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_order_route``
     - FILTER=1
     - 5,889
     - 0
     - 0
     - +551 ps
     - +71 ps
     - +1,039 ps
     - +47 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_route_compute``
     - coherent
     - 710
     - 0
     - 0
     - +525 ps
     - +183 ps
     - +1,024 ps
     - +142 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_route_table``
     - coherent
     - 4,769
     - 0
     - 0
     - +1,674 ps
     - +47 ps
     - +1,806 ps
     - +44 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_regs``
     - coherent
     - 8,072
     - 0
     - 0
     - +1,301 ps
     - +55 ps
     - +1,400 ps
     - +46 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_err``
     - coherent
     - 8,990
     - 0
     - 0
     - +1,002 ps
     - +67 ps
     - +1,480 ps
     - +36 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_alloc``
     - NUM_IN=8, NUM_OUT=8
     - 15,636
     - 0
     - 0
     - +208 ps
     - +71 ps
     - +876 ps
     - +37 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_alloc_credit``
     - coherent
     - 687
     - 0
     - 0
     - +884 ps
     - +50 ps
     - +1,660 ps
     - +48 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_xbar``
     - NUM_IN=8, NUM_OUT=8
     - 25,535
     - 0
     - 0
     - +1,414 ps
     - +61 ps
     - +1,698 ps
     - +59 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_slice_arb``
     - coherent
     - 946
     - 0
     - 0
     - +674 ps
     - +96 ps
     - +1,096 ps
     - +46 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_sf_check``
     - coherent
     - 1,768
     - 0
     - 0
     - +241 ps
     - +146 ps
     - +893 ps
     - +123 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_slice_decide``
     - coherent
     - 3,142
     - 0
     - 0
     - +395 ps
     - +100 ps
     - +963 ps
     - +100 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_trk_pend``
     - coherent
     - 5,721
     - 0
     - 0
     - +873 ps
     - +39 ps
     - +1,691 ps
     - +38 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_ingress_rx``
     - coherent
     - 1,734
     - 0
     - 0
     - +895 ps
     - +76 ps
     - +1,204 ps
     - +39 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_ingress_decode``
     - FILTER=1
     - 39
     - 0
     - 0
     - +1,170 ps
     - +100 ps
     - +1,343 ps
     - +100 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_ingress_credit``
     - coherent
     - 1,407
     - 0
     - 0
     - +1,135 ps
     - +79 ps
     - +1,331 ps
     - +38 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_ingress_err``
     - coherent
     - 3,786
     - 0
     - 0
     - +1,332 ps
     - +30 ps
     - +1,419 ps
     - +39 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_ingress_coh``
     - coherent
     - 7,937
     - 0
     - 0
     - +1,388 ps
     - +40 ps
     - +1,460 ps
     - +41 ps
     - proved
     - pass
     - c92b6b2
   * - ``csw_egress_buf``
     - coherent
     - 9,836
     - 0
     - 0
     - +1,255 ps
     - +32 ps
     - +1,601 ps
     - +38 ps
     - proved
     - pass
     - c92b6b2

Every unit in the table passes. With the port clock, most units need no
hold buffer, the error block 329 and the snoop multicast engine 1,484. The
egress needed 17,011 when its ports were timed from the ideal clock edge,
and it has not been laid out again since.

At the BC corner the timer passes over one arc of the XOR and XNOR cells
(a non-unate arc from A to Y) that the fast library has and the slow one,
which the design is linked to, does not. The two unate arcs of those pins
are timed at both corners.

These units were not laid out for this table:

.. list-table::
   :header-rows: 1

   * - Unit
     - Reason
   * - ``csw_trk``
     - 139,504 cells whole, four times the largest unit above; its run was
       not started
   * - ``csw_ingress_voq``, ``csw_egress_gen``, ``csw_egress``,
       ``csw_coh_net``, ``csw_sf_bank``, ``csw_fab_in``
     - not reached
   * - ``csw_fab_elem``, ``csw_fab_first``, ``csw_fab``, ``csw_slice_core``,
       ``csw_slice``, ``csw_ingress``, both builds whole
     - above 40,000 cells at every size of their own parameters that was
       tried, or laid out through their parts only

The units of the earlier table that are not in this one (the egress, its
generator and the ingress VOQ) passed from the RTL of commit 74e3b80 with
the port delays timed from the ideal clock edge. Their RTL has changed since, and they have not been laid
out again.


Gate level
----------

``make gate-synth`` synthesizes the 8-port build without its filter (8
ports, one VC per class, 256-bit flits, flat crossbar) into
``build/gate/synth/``, and ``make gate-test`` runs that netlist in the
top-level testbench (``GATE_TEST``, ``smoke`` by default, seed
``GATE_SEED``). The simulator uses the ASAP7 cell models of the flow's
platform without their timing (``-nospecify``) and the RAM macro models of
``rtl/prim/models``. ``syn/gate/csw_top_gate.sv`` stands in for
``csw_top``: it maps the testbench's port arrays onto the netlist's vectors
and asserts that every control output (``link_ready_o``, ``rx_crd_valid_o``,
``tx_valid_o``, ``pready_o``, ``pslverr_o`` and ``irq_o``) is 0 or 1 at
every rising edge once the reset is released. Every register starts
unknown, because the run has no random start state.

.. list-table:: Gate level, 8-port build, RTL of commit 26b0ca9
   :header-rows: 1

   * - Run
     - Result
   * - ``make gate-synth``
     - 399,696 cells, 61,457 registers; the layout estimate meets 2.5 ns
       with 3 ps to spare, the worst slack with estimated wires is -114 ps
   * - ``make gate-test`` (``smoke``, seed 11)
     - passes: 385 cycles, 40 messages delivered as the model predicts,
       none lost, and no control output unknown out of reset

Only ``smoke`` has been run at gate level. The coherent and pooling builds
and the builds with a filter have not been simulated as netlists.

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
prints the closing count of the tests last. ``make -j``, ``DV_COMPILE_JOBS``,
``UNIT_JOBS``, ``FORMAL_JOBS`` and ``MUTANT_JOBS`` are the machine's core
count from ``nproc``. The top-level parts each run as many simulations at a
time as the cores and the free memory allow, at 5 GB a run above 8 GB kept
free. Synthesis, the model checks, the layout and the gate-level run are not
part of CI.

The whole list in every build does not fit the two-core budget, so
``make dv-test`` runs a subset in pooling (20 tests), MAX32 (6 tests and
``coh_flows``) and the 16-port multistage build (8 tests), set by the
``DV_CI_TESTS_<build>`` lists in ``dv/dv.mk``, and ``make dv-test-full`` runs
every test in every build outside CI.

The last run of ``bash .ci/run`` in a fresh clone, with an empty ``HOME``,
passed on this project's 8-core, 23 GB machine in 39 minutes of wall time
and 184 minutes of CPU time (user and system, of every process it started).
Memory let each top-level part run two simulations at a time there, so the
cores were often idle. On two cores the wall time is about the CPU time
divided by two, about an hour and a half, inside the two-hour limit but not
well inside it, and the README lists it.

.. list-table:: CPU seconds of that run by part
   :header-rows: 1

   * - Part
     - CPU time
   * - ``dv-test``: coherent (35 runs), pooling (20), MAX32 (6), 16-port
       multistage (8)
     - 1,259 s, 1,636 s, 876 s, 185 s
   * - ``dv-coh``: coherent (20 runs), MAX32 (1)
     - 1,058 s, 154 s
   * - ``coverage``: MIN8 runs in Verilator (52 runs)
     - 1,012 s, besides its Verilator builds
   * - the rest: lint, elab, unit tests, coverage builds, proofs, mutants
     - about 5,000 s
