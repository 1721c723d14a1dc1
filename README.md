# Cochineal-SW

Cochineal-SW is a coherent chiplet switch delivered as a SystemVerilog IP. It
has 8 to 32 ports, each moving one flit per cycle in each direction, four
message classes (request, snoop, response, data) on one to four virtual
channels each, credit-based flow control with dedicated, protected and general
pools, and route-by-destination with adaptive choice among up to four
candidate ports. Ordered requests and posted writes keep their order within
their ordering domain, also across route-table writes. In builds with a snoop
filter, four coherence slices track which caching agents hold each line and
turn a home's broadcast snoop into copies for the sharers only. It is written
for one 400 MHz clock on ASAP7.

```
             +------------------------------------------------------------+
  rx[p] ---->| ingress p: credit check, decode, route compute, ordering   |
  crd[p] <---|   tracker and wait queues, 64-flit shared buffer, VOQs,    |
             |   error queue, slice operations held until their verdict   |
             +-------+------------------------------------+---------------+
                     | VOQ heads        ^ grant           | operations ^ verdicts
                     v                  |                 v            |
             +------------------------------+   +-------------------------+
             | flat: allocator (separable,  |   | port-to-slice network   |
             |  input-first, one pass, class|   +------------+------------+
             |  priority, round robin, age  |                v
             |  override, buffer credits)   |   +-------------------------+
             |  and registered crossbar     |   | 4 coherence slices:     |
             | multistage: 3 stages of      |   |  filter bank (16-way,   |
             |  buffered 8x8 elements,      |   |  SECDED, true LRU),     |
             |  adaptive path, fences       |   |  tracker (192 entries), |
             +--------------+---------------+   |  pending table, snoop   |
                            v                   |  multicast engine       |
             +------------------------------+   +------------+------------+
  tx[p] <----| egress p: per-VC queues,     |<---------------+ snoop copies, filtered
  crd[p] --->|  downstream credits, deficit |                  and error responses
             |  round robin over classes    |----> departures: Complete to the
             +------------------------------+      slices, counts to the ingress
  APB4 ----> registers: route and agent tables, filter control, fences,
             class weights, timeouts, error log, counters
```

## Builds

| Build | Ports | VCs per class | Flit | Fabric | Snoop filter |
|---|---|---|---|---|---|
| `csw_coherent` | 16 | 2 | 512 bits | flat crossbar | 128K entries, 16-way, 4 banks, 16 agents |
| `csw_pooling` | 32 | 2 | 256 bits | three stages of 8x8 elements, fences | none |

Both come from `csw_top` through parameters. The test corners are 8 ports
with one VC per class, 256-bit flits and a 16K-entry filter, and 32 ports with
four VCs per class, 512-bit flits, the multistage fabric and a 512K-entry
filter. `doc/flow.rst` lists every build that lint, elab and the tests use.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | package, primitives, units, top level and build wrappers, file lists |
| `include/` | C register header |
| `dv/` | top-level testbench, reference model, tests, unit testbenches, mutants |
| `model/` | Murphi models of the coherence protocol and the slice pipeline |
| `doc/` | specification (`interface.rst`, `coherence.rst`), unit notes, design review, flow |
| `syn/` | timing constraints, synthesis settings, layout configuration and the gate-level wrapper |
| `tools/` | everything specific to the team's synthesis, layout, simulation and equivalence tools |

## Running

`make test` is the test command: unit tests, the top-level list and the
coverage runs, with one closing count. CI runs `bash .ci/run`, which installs
what it needs and runs `make lint elab test formal`, then the mutant rows of
the units listed in the Makefile. `doc/flow.rst` lists every target, and
`tools/README.rst` says which tool runs each step.

## Measured results

| Figure | Build | Result | Target | Measured by |
|---|---|---|---|---|
| Zero-load latency, single-flit request that no slice handles, rx to tx | coherent | 5 cycles | at most 6 | `make dv-perf` |
| Same | pooling | 10 cycles | at most 10 | `make dv-perf` |
| Same | 8 ports, 1 VC | 5 cycles | none set | `make dv-perf` |
| Same | 16 ports, multistage | 10 cycles | none set | `make dv-perf` |
| Zero-load latency, single-flit caching read through its slice, rx to the home's tx | coherent | 18 cycles (5 for a read that no slice handles, same run) | none set | `make dv-perf` |
| Accepted load, uniform random unicast, four classes, sinks always ready | coherent | 83.7% | at least 80% | `make dv-perf` |
| Same | pooling | 84.7% | at least 80% | `make dv-perf` |
| Same | 8 ports, 1 VC | 89.5% | at least 80% | `make dv-perf` |
| Same | 16 ports, multistage | 85.7% | none set | `make dv-perf` |
| Same | 32 ports, 4 VCs, 512K filter | 84.9% | at least 80% | `make top-test TEST=perf_throughput BUILD=max32` |
| Accepted load with one of four middle elements fenced, against unfenced | pooling | 80.4% (67.2% against 83.6%) | at least 70% | `make dv-perf` |
| Fewest request flits per cycle on any other tx over a 2,000-cycle window while one port takes no request, uniform requests at the full rx rate | pooling | 0.37 | at least 0.4 (interface specification, Performance) | `make top-test TEST=fab_blocked_home SEED=46 BUILD=pooling` |
| Same | 16 ports, multistage | 0.75 | at least 0.4 | `make top-test TEST=fab_blocked_home SEED=46 BUILD=ms16` |
| Accepted load, single-flit messages only (information) | coherent | 79.2% | none set | `make dv-perf` |
| Filter pipeline passes per bank per cycle, conflict-free caching reads with their whole flow, 40-cycle home round trip | coherent | 0.94 (0.31 reads) | 1 | `make dv-perf` (`perf_filter_rate`) |
| Same | 32 ports, 512K filter | 0.99 (0.33 reads) | 1 | `make top-test TEST=perf_filter_rate BUILD=max32` |
| Filter pipeline passes per bank per cycle, conflict-free Lookups of lines with no sharer whose homes send no snoop, 40-cycle home round trip | coherent | 1.02 (0.51 Lookups, each with its Complete) | 1 | `make top-test TEST=perf_filter_rate_nosharer SEED=81 BUILD=coherent` (also run by `make dv-perf`) |
| Filter Lookups per bank per cycle, burst of 120 reads a slice to lines with no sharer, held at their homes (no snoop or Complete) | coherent | 0.94 (480 reads in 128 cycles) | 1 | `make top-test TEST=perf_filter_rate SEED=78 BUILD=coherent` |
| Line and branch coverage of the RTL, 8-port build with its filter and two unit testbenches (the multistage fabric's two files not measured) | 8 ports | 99.4% of lines, 98.0% of branches, 4 of 4 required cover points hit | 90% each | `make coverage` |
| Line and branch coverage of the RTL, 8-port build with its filter and two unit testbenches, before the whole-fabric testbench joined (the multistage fabric's two files not measured) | 8 ports | 99.4% of lines, 98.0% of branches, 4 of 4 required cover points hit | 90% each | `make coverage` |
| Line and branch coverage of `csw_fab` and `csw_fab_first` by the whole-fabric testbench alone, and the fence cover point | 16-port fabric, 1 VC | 100% of lines (113), 100% of branches (52), `FenceMiddleWithFlits` hit | 90% each | the fabric testbench's runs of `make coverage` |
| Same, with the 16-port multistage build (`COV_FABRIC=1`), outside CI | 8 ports and 16-port multistage | 99.5% of lines, 98.7% of branches, 5 of 5 required cover points hit | 90% each | `make coverage COV_FABRIC=1` |
| Proofs of the units at small sizes | units | 15 of 16 proved (12 unbounded, 3 bounded at 12, 8 and 56 cycles), 1 known failure | all | `make formal` |
| Mutant rows of the units in CI | units | 35 rows: 30 killed, M03, M14 and M21 proved equivalent, M07 and M11 waived | all killed, proved or waived | `make mutants` |
| Layout estimate of setup slack at 2.5 ns, slow corner, whole coherent build | coherent | -157 ps | 0 or better | `make synth` |
| Worst setup slack with estimated wires, same run | coherent | -731 ps | 0 or better | `make synth` |
| Cells, same run | coherent | 2,608,292 | none set | `make synth` |
| Units placed and routed at both corners with every check passed | units | 17 of 18 run | all | `make pnr` |
| Top-level `smoke` on the synthesized 8-port netlist from X, control outputs known out of reset | 8 ports, no filter | pass | pass | `make gate-test` |

The latency and load figures come from the top-level testbench in the team
simulator, on traffic that no slice processes, as the targets are defined,
in the builds with their filters. The fenced figure of the 16-port multistage
build (55.9% of its unfenced load, one of two middle elements fenced, by `make top-test BUILD=ms16 TEST=perf_fenced SEED=44`) has no
target. The worst path with estimated wires runs from a link-up register,
whose fan-out to every ingress queue is not yet buffered at that stage; the
layout estimate includes that repair. A caching read adds the round trip to its
slice: the ingress holds it until the slice has looked up the line, set the
sharer bit and opened the tracker entry, about 13 cycles on top of the
ordinary path. A caching read takes three passes through its bank (Lookup,
the home's snoop, Complete), so on whole read flows the filter carries about
a third of a read per bank per cycle. The layout results are per unit, on the
RTL before the last timing changes of the ingress, egress, allocator and
slices (`doc/flow.rst`, Layout, names the units and their sizes).

## Known issues

| Item | Reason |
|---|---|
| Timing at 400 MHz | the whole coherent build misses 2.5 ns by 157 ps by the synthesis tool's layout estimate and by 731 ps with estimated wires (`make synth`). Alone, the ingress misses by 65 ps and the egress by 100 ps (paths from inputs at the constraint's 500 ps input delay), the first stage of the multistage fabric by 106 ps, and a fabric element (its default parameters, no queue cap) by 512 ps, from `in_meta_i` to its buffer's message links (`make synth SYNTH_TOP=<module>`). |
| Layout | `csw_snp_mcast` ends with 889 router DRC markers at the pin edges of its register-file macros. The larger units (tracker, operation network, slice core, fabric element, filter bank, 8x8 crossbar) and both builds whole were not laid out, and the 17 passing units were laid out from the RTL before the last timing changes. Units are timed from the ideal clock edge with a 50 ps minimum input delay, which makes wide units need many hold buffers. |
| Gate level | only `smoke` has run on the synthesized 8-port netlist, which has no filter. |
| Filter rate | 0.94 pipeline passes per bank per cycle in the coherent build (0.95 on the test list's seed) and 0.99 in the 32-port corner, against one (known failures of `perf_filter_rate`). Each port offers one Lookup at a time, so a port whose slice queue is full cannot feed another slice. On Lookups of lines with no sharer and no home snoop the coherent build passes with 1.02 (`perf_filter_rate_nosharer`), which was not run in the 32-port corner, since no 32-port build was made for this landing. |
| Coverage | the multistage fabric's `csw_fab` and `csw_fab_first` and the cover point of a middle element fenced with flits inside are measured only by `make coverage COV_FABRIC=1` (the 16-port multistage build, about 40 CPU minutes of C++), which CI leaves out for its cost (74 CPU minutes). That run passed here with both files at 100% and the cover point hit. Lines that no passing test reaches are listed in `dv/README.rst`. |
| Mutants | M30 (reset value of a first-stage route register) survives with no closed proof (`dv/mutants/eqy/prove.sh M30` was undecided), so the fabric first stage's rows are not in CI. M03's proof is unbounded only at 2 slots and bounded to 8 cycles at 64. |
| 16-port multistage `link_reset` | a poisoned message cut on rx by its link going down is logged at its header, as the specification says, but the model logs poison only when it routes a message, so seed 28 counted one less before the fabric's last changes (it passes now). The model is not changed. |
| Data over responses | the allocator of the flat crossbar and of the fabric elements (`csw_alloc`) picks the class of each (input, output) pair by a fixed order, data before response at the same grant level, so a standing data backlog on one pair holds that pair's responses back until it drains or the age override fires. The first stage of the multistage fabric takes turns between the two; the allocator has not been changed. Found by reasoning, with no failing test. |
| Multistage blocking | requests held by a home that accepts none stop, once one of them heads a middle-element queue (first in, first out per class and middle output), the requests behind it for the other egress ports of that home's output element. The queue caps of `doc/fabric.rst` (Queue caps) keep requests to the ports of the other output elements moving. So the blocked-home request rate of `doc/interface.rst` (Performance) is missed for those seven ports: the top-level test of that rule (`fab_blocked_home`, not yet in this tree's test list) measured, in the pooling build, 0.17 request flits per cycle on port 30 (port 31 blocked) against 0.4, and 0.75 at the fewest in the 16-port multistage build (a pass). Snoops, responses and data are not held up. |
| 16-port multistage `protected_pool` | 34.8 snoop, response and data flits per 40 cycles reach the blocked home, but 12 completions from it wait past the test's 200 cycles, probably in the fabric element buffers; not analysed. Outside the CI subset of that build. |
| Ordering | a caching read held for its slice makes every later ordered request of its port's request class wait, since the wait queue is per class (as the specification says); a domain pinned to an egress whose partner returns no credit is not timed out. |
| Tracker timeouts | after a write lowers `TRK_TIMEOUT`, entries opened before and after it can fall due together and be freed up to 12 ticks late until the older deadlines pass; a stalled generated-response queue also delays timeouts (`doc/coherence.rst`). |
| Per-slice Lookup outputs | each ingress now offers a Lookup to every slice at once (interface specification, Operations to the slices). No separate design review of that change was run. |
| Data over responses | the allocator of the flat crossbar and of the fabric elements (`csw_alloc`) picks the class of each (input, output) pair by a fixed order, data before response at the same grant level, so a standing data backlog on one pair holds that pair's responses back until it drains or the age override fires. The first stage of the multistage fabric takes turns between the two; the allocator has not been changed. Found by reasoning, with no failing test. |
| 32-port corner | CI runs 7 of its tests, pooling 20 and the 16-port multistage build 8 (`make dv-test-full` runs everything). The 512K-entry filter sweeps for about 4,100 cycles after every reset, so each 32-port run costs about 150 CPU seconds, and broadcast-mode drains with 24 agents take up to 7,800 cycles. Its Verilator `-Wall` lint is left to slang. |
| CI time | `bash .ci/run` passed in 39 minutes on this 8-core machine, where memory allows two simulations a part at a time, against the half hour aimed at. It used 184 CPU minutes, so about an hour and a half is expected on 2 cores: inside the two-hour limit, but not well inside it. The CI subsets in `dv/dv.mk` are where to save more. |
| Fencing | the empty bit's bound of 528 cycles holds only while the fenced element's outputs find room downstream; a flit in the fenced element has one way out. |
| Filter write buffers | each sub-bank has a four-row write buffer with a 16-cycle wait bound, added to lift the filter rate. The pipeline model never holds more than one buffered row (`doc/coherence.rst`, Models), so more rows are exercised only in simulation, and no separate design review of the buffers was run. |
| Slice core timing | `make synth SYNTH_TOP=csw_slice_core SYNTH_THREADS=2` gives -64 ps at 2.5 ns with the four-row buffers, and -27 ps on the tree before them, on the path from the read sub-bank select through SECDED decode and the victim choice, which the buffers do not touch. The whole slice (+60 ps) was last synthesized before the buffers. |
| Complete passes | a Complete takes a pipeline pass, and so a cycle that a waiting Lookup could use (`doc/coherence.rst`, Filter pipeline). |
| Protocol model | the silent-home half of the timeout rule is not modelled, the timeout cuts run one agent per line, and the pipeline model has two sets, so at most one row waits in its write buffer and its wait bound is four cycles against the RTL's 16 (`doc/coherence.rst`, Models). |
| Fabric queue caps and registered pick | the caps on the element buffers, the data and response turns and the registered pick of the first stage (`doc/fabric.rst`) had no separate design review. |
| Aged allocator requests | a pair held at the aged level waits without bound when another pair of its input drops in and out of the aged level in step with the output pointers (known failure `csw_alloc.free3` of `make formal`). The bound of NUM_OUT x NUM_OUT x NUM_IN cycles holds only while the input's aged pairs stay aged until granted. |
| Formal proofs | the receive credits and the fabric element input are proved only to 12 and 8 cycles from reset. The coherence tracker's ownership proof covers the tracker's search, not the slice pipeline's duties. The tracker timeout is proved only to 56 cycles from reset at 2 entries. The ingress buffer slots, the whole fabric element and fencing have no proof. The checks not proved run in the simulator (`dv/formal/README.rst`, Not covered). |
| Area | each slice keeps about 39,000 registers, and the fabric element buffers are 40, 48 and 64 flits at 1, 2 and 4 VCs. |
