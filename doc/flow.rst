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
     - ``unit-test``, then ``dv-test``, with one closing count
     - ``build/test/``
   * - ``make compile``
     - the simulator compiles the RTL of each lint build
     - ``build/compile/``
   * - ``make synth``
     - full-size synthesis of ``csw_coherent`` at the slow corner
     - ``build/synth/``
   * - ``make model``
     - the Murphi protocol models
     - set by ``model/model.mk``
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

* ``unit-test``, the unit testbenches in the team simulator;
* ``dv-test``, the top-level test list in every build of ``dv/dv.mk``
  (coherent, MIN8, MAX32, pooling, and 16 ports with the multistage fabric),
  with the subsets given under CI below;
* ``dv-coh``, the coherence tests in the builds with a filter;
* ``dv-verilator-smoke``, which builds the top-level testbench in Verilator
  for MIN8 and runs ``smoke`` there, so that the Verilator build that the
  coverage runs need keeps working.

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

``syn/config.mk`` holds the OpenROAD flow settings for the same design, with
both corners and the macro views. The constraints in ``syn/csw.sdc`` use SDC
commands that OpenROAD accepts. Every port except the clock and the reset has
separate minimum and maximum delays, and the reset has a false path because
it is released through the reset synchronizer.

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
runs ``make lint elab test`` side by side, with each target's output printed
whole when it ends. It then runs ``make mutants`` once ``MUTANT_UNITS`` names
a unit, and prints the closing count of the tests last. Every job count
(``make -j``, ``DV_RUN_JOBS``, ``DV_COMPILE_JOBS`` and ``MUTANT_JOBS``) is the
machine's core count from ``nproc``. Synthesis, the model checks and the
layout are not part of CI.

The CI budget is ten minutes on the 8-core machine the project is built on
and well inside two hours on two cores. The whole test list in all five
top-level builds does not fit in that, so ``make dv-test`` runs the whole list
in coherent, MIN8 and pooling, and a subset in MAX32 (13 tests) and in the
16-port multistage build (8 tests), set by ``DV_CI_TESTS_max32`` and
``DV_CI_TESTS_ms16`` in ``dv/dv.mk``. The subsets cover every class and VC,
multi-flit data, reset, errors, ordering, fences and the figures. The run
prints how many tests each subset left out, and ``make dv-test-full`` runs
every test in every build outside CI. The top-level runs are also bounded by
the free memory (two GB a run), and each has a wall-clock limit of 30
minutes.

The figures below were taken one part at a time with two jobs, on that
machine while other work loaded it, so they are CPU seconds (user and
system) rather than wall time. On an idle machine the wall time of CI is
about the CPU total divided by the cores, as long as no single step is
longer.

.. list-table::
   :header-rows: 1

   * - Part
     - Measured by
     - CPU time
   * - Verilator lint, coherent and MIN8
     - ``make lint-verilator-coherent``, ``make lint-verilator-min8``
     - 96 s and 30 s (one thread each)
   * - slang lint, four builds
     - ``make lint-slang-<build>``
     - 5 s
   * - elab, coherent and MIN8
     - ``make elab-coherent``, ``make elab-min8``
     - 32 s
   * - top-level test, per run
     - ``make top-test`` on samples of the list
     - 5 to 12 s (MIN8), 17 to 22 s (coherent), 22 to 34 s (16-port
       multistage), 57 to 110 s (MAX32), 63 to 85 s (pooling)
   * - Verilator build of MIN8 and ``smoke``
     - ``make dv-verilator-smoke``
     - 521 s, nearly all of it the C++ build

Not timed here: Verilator lint of the pooling build (one thread, like the
other Verilator lints), elab of the 32-port builds, the unit tests as they
stand now, the coherent tests of ``dv-coh``, and the mutant run. From the
samples above, the top-level list as CI runs it comes to about two CPU hours,
most of it in pooling (about 45 tests at about 80 s) and MAX32. CI on two
cores is therefore expected to take about an hour plus the parts not timed,
and on eight idle cores about 20 minutes. That misses the ten minutes aimed
at, and the README lists it. The long random tests in the 32-port builds are
the first place to save more, by scaling their length with the port count.
