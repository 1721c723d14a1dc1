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

Each figure names the make target that measured it. Figures marked *CI run*
come from the logs of the last `bash .ci/run` (`make test` and `make
formal`), on the RTL that this README describes; the others were measured on
an earlier tree of this landing, as the notes say.

| Figure | Build | Result | Target | Measured by |
|---|---|---|---|---|
| Zero-load latency, single-flit request that no slice handles, rx to tx | coherent | 5 cycles | at most 6 | `make test` (`perf_latency`, CI run) |
| Same | pooling | 10 cycles | at most 10 | `make test` (`perf_latency`, CI run) |
| Same | 8 ports, 1 VC | 5 cycles | none set | `make test` (`perf_latency`, CI run, Verilator) |
| Same | 16 ports, multistage | 10 cycles | none set | `make test` (`perf_latency`, CI run) |
| Zero-load latency, single-flit caching read through its slice, rx to the home's tx | coherent | 18 cycles (5 for a read that no slice handles, same run), before the per-slice Lookup outputs | none set | `make dv-perf` (`perf_coh_latency`) |
| Accepted load, uniform random unicast, four classes, sinks always ready | coherent | 83.8% | at least 80% | `make test` (`perf_throughput`, CI run) |
| Same | pooling | 84.8% | at least 80% | `make test` (`perf_throughput`, CI run) |
| Same | 8 ports, 1 VC | 88.4% | at least 80% | `make test` (`perf_throughput`, CI run, Verilator) |
| Same | 16 ports, multistage | 85.7% | none set | `make dv-perf DV_BUILDS="pooling ms16"`, before the last merges |
| Same | 32 ports, 4 VCs, 512K filter | 84.9%, on the previous landing's RTL | at least 80% | `make top-test TEST=perf_throughput BUILD=max32` |
| Accepted load with one of four middle elements fenced, against unfenced | pooling | 80.0% (68.1% against 85.1%) | at least 70% | `make test` (`perf_fenced`, CI run) |
| Fewest request flits per cycle on any other tx over a 2,000-cycle window while one port takes no request | pooling | 0.17 (port 30, on the held port's output element) | at least 0.4 (interface specification, Performance) | `make test` (`fab_blocked_home`, CI run) |
| Same | 16 ports, multistage | 0.75 | at least 0.4 | `make test` (`fab_blocked_home`, CI run) |
| Filter pipeline passes per bank per cycle, conflict-free caching reads with their whole flow, 40-cycle home round trip | coherent | 0.99 (0.33 reads) | 1 | `make test` (`perf_filter_rate`, CI run) |
| Same | 32 ports, 512K filter | 0.99 (0.33 reads), before the last merges | 1 | `make top-test TEST=perf_filter_rate SEED=78 BUILD=max32` |
| Filter Lookups per bank per cycle, burst of 120 reads a slice to lines with no sharer, held at their homes | coherent | 0.94 (480 reads in 128 cycles) | 1 | `make test` (`perf_filter_rate`, CI run) |
| Same | 32 ports, 512K filter | 0.89 (480 reads in 135 cycles), before the last merges | 1 | `make top-test TEST=perf_filter_rate SEED=78 BUILD=max32` |
| Filter pipeline passes per bank per cycle, conflict-free Lookups of lines with no sharer, homes that send no snoop | coherent | 1.02 (0.51 Lookups, each with its Complete) | 1 | `make top-test TEST=perf_filter_rate_nosharer SEED=81 BUILD=coherent` |
| Line and branch coverage of the RTL: 8-port build with its filter, the whole-fabric, fabric-element and slice-core testbenches | 8 ports, 16-port fabric | 99.3% of lines, 98.3% of branches, 5 of 5 required cover points hit (one run, `coh_ecc`, failed in the coverage build and was fixed after it) | 90% each | `make coverage` (CI run) |
| Proofs of the units at small sizes | units | 15 proved (12 unbounded, 3 bounded at 8, 12 and 56 cycles), 1 known counterexample | all | `make formal` (CI run) |
| Mutant rows of the units in CI | units | 35 rows: 30 killed, M03, M14 and M21 proved equivalent, M07 and M11 waived | all killed, proved or waived | `make mutants` (CI run) |
| Layout estimate of setup slack at 2.5 ns, slow corner, whole build | coherent | -146 ps | 0 or better | `make synth`, RTL before the last merges |
| Worst setup slack with estimated wires, same run | coherent | -654 ps | 0 or better | `make synth` |
| Cells (registers), same run | coherent | 2,638,348 (425,654) | none set | `make synth` |
| Layout estimate of setup slack, whole build | pooling | -133 ps | 0 or better | `make synth`, RTL of the previous landing |
| Worst setup slack with estimated wires, same run | pooling | -993 ps | 0 or better | `make synth` |
| Cells (registers), same run | pooling | 5,398,232 (792,674) | none set | `make synth` |
| Units placed and routed at WC and BC with every check passed | units | 21 of 21 run, RTL of the previous landing (`doc/flow.rst`, Layout) | every unit | `make pnr` |

The latency and load figures come from the top-level testbench on traffic
that no slice processes, as the targets are defined, in the builds with
their filters. The multistage builds take 10 cycles since the first stage
registers its head pick (`doc/fabric.rst`). A caching read adds the round
trip to its slice: the ingress holds it until the slice has looked up the
line, set the sharer bit and opened the tracker entry. A caching read takes
three passes through its bank (Lookup, the home's snoop, Complete), so on
whole read flows the filter carries about a third of a read per bank per
cycle. The synthesis figures are the synthesis tool's own: the layout
estimate counts wires, the clock tree and port buffers after its repair,
while the slack with estimated wires uses ideal clocks and wire loads by
fan-out before any repair (`doc/flow.rst`, Synthesis).

## Known issues

| Item | Reason |
|---|---|
| Timing at 400 MHz | neither build meets 2.5 ns as a whole: coherent -146 ps by the layout estimate and -654 ps with estimated wires, worst path from the allocator's buffer-credit register through its grant into the ingress queues; pooling -133 ps and -993 ps, from the ingress age limit through a queue's aged flag to the allocator request, registered since and not synthesized again (`make synth`). Alone (`make synth SYNTH_TOP=<module>`): the fabric first stage -106 ps, a fabric element -512 ps (default parameters, from `in_meta_i` into its buffer's message links), the slice core -64 ps (read sub-bank select through SECDED decode and the victim choice), the egress 0 ps by the layout estimate and -292 ps with estimated wires (its fabric input path). The egress pick now also takes the partner's ready level straight from its input, which has not been synthesized. Two attempts were made at the first stage and the slice core. |
| Layout | 21 units pass every check of `make pnr` on the previous landing's RTL. Not reached: `csw_ingress_voq`, `csw_egress_gen`, `csw_egress`, `csw_coh_net`, `csw_sf_bank`, `csw_fab_in`; `csw_trk` (139,504 cells) was not run; the fabric element, the first stage, the slice core, the slice, the ingress and both builds are above 40,000 cells at every size tried and are laid out only through their parts. Units changed in this landing (the ingress coherence stage and buffer, the operation network, the slice core and filter bank, the fabric, the egress) were not laid out again. |
| Gate level | `make gate-synth` and `make gate-test` now take the 8-port build with its filter and run `coh_flows`, but neither has run on this landing's RTL; the last gate-level pass was `smoke` on the 8-port build without a filter. |
| Filter rate | on whole caching-read flows 0.99 pipeline passes per bank per cycle in the coherent build and 0.99 in the 32-port corner, and 0.94 and 0.89 Lookups per bank per cycle on a burst of Lookups alone, against one (known failures of `perf_filter_rate`). A Complete takes a pipeline pass (`doc/coherence.rst`, Filter pipeline). Lookups whose homes send no snoop reach 1.02 passes. A conflict-free stream whose sets all fall in one sub-bank needs a read and a write of one one-port RAM for every Lookup, so it runs at about half a Lookup per bank per cycle (design review R3-2, not measured). Two attempts were made, per-slice Lookup outputs from the ports and four-row write buffers. |
| Multistage blocking | `fab_blocked_home` fails in pooling (known failure): requests to the other seven ports of a held port's output element stall behind a held request at the head of a middle element's first-in first-out queue. The queue caps keep requests to the other output elements moving, and snoops, responses and data are not held up. The 16-port multistage build passes, where the rule's eight first requests a port do not fill the buffers; a probe there with 24 requests a port to the held home stopped request delivery to every other port. |
| Data over responses | the allocator of the flat crossbar and of the fabric elements picks data before responses at the same grant level, so a standing data backlog on one (input, output) pair holds its responses back until it drains or the age override fires. The first stage of the multistage fabric takes turns. Found by reasoning and by `protected_pool` in the multistage build, with no failing test in the flat builds. |
| Aged allocator requests | a pair held at the aged level waits without bound when another pair of its input drops in and out of the aged level in step with the output pointers (known counterexample `csw_alloc.free3` of `make formal`). |
| Seed sweep | `make dv-seeds` found the lost-message fault of the egress (fixed, and its seeds are in the test list). Run in this landing: `link_reset` over 100 seeds, `order_link_cut` 30, `order_random` 24, `coh_reset` and `coh_random` 10 each in the 8-port build, and `link_reset` 8 and `order_link_cut` 3 in the coherent build, before the fix. A run of all five over 100 seeds in the 8-port build on the final RTL was started and stopped unfinished, to leave the machine to the CI run. The coherent build has not had 100 seeds of each test. |
| Design review of the per-slice Lookup outputs and the write buffers | rows R3-1 to R3-8 of `doc/design_review.rst` are not fixed: the sweep after `SF_CTRL.init` may start with rows still buffered, the pipeline model holds one buffered row, the release time and the bit-flip rule are not stated fully, and four text faults. |
| Fabric queue caps and registered pick | no separate design review was run of the caps, the data and response turns and the registered pick of the first stage (`doc/fabric.rst`). |
| Formal proofs | the receive credits and the fabric element input are proved to 12 and 8 cycles from reset, and the tracker timeout to 56 cycles at two entries. The tracker proof assumes the slice pipeline's side. The ingress buffer slots, the whole fabric element and fencing have no proof; their checks run in the simulator (`dv/formal/README.rst`). |
| Mutants | M30 (reset value of a first-stage route register) survives: no test can see it, and its miter's induction step was undecided after 26 minutes, so the fabric first stage's rows are not in CI. M03's proof is unbounded only at 2 slots. |
| Ordering | a caching read held for its slice makes every later ordered request of its port's request class wait, since the wait queue is per class (as the specification says); a domain pinned to an egress whose partner returns no credit is not timed out. |
| Tracker timeouts | after a write lowers `TRK_TIMEOUT`, entries opened before and after it can fall due together and be freed up to 12 ticks late; a stalled generated-response queue also delays timeouts (`doc/coherence.rst`). |
| 32-port corner | CI runs 7 of its tests (`make dv-test-full` runs all). The 512K-entry filter sweeps for about 4,100 cycles after every reset, so each 32-port run costs about 150 CPU seconds; the sweep has not been shortened. Its Verilator `-Wall` lint is left to slang. |
| Full list | `make dv-test-full`, every test in every build, has not been run on this landing's RTL; of the tests that CI leaves out (`doc/flow.rst`, CI), some ran on earlier trees of this landing and some, most of the 32-port corner's among them, did not run in it. |
| CI time | the last `bash .ci/run`, in a fresh clone with an empty HOME on this 8-core machine while other runs loaded it, took 51 minutes of wall time and 221 CPU minutes, against the 30 minutes and 110 CPU minutes aimed at. The CI subsets cut the top-level runs in the simulator, but the whole-fabric testbench, the new proofs, the added `link_reset` seeds and the blocked-home runs were added. On 2 cores close to 110 minutes are expected, near the two-hour limit. That run failed on two tests, both dealt with after it: `coh_ecc` in the coverage build (a testbench fault in finding the filter bank's path, fixed, and the test passes there alone) and `order_full` in the 32-port corner (listed). It was not repeated. |
| Fencing | the empty bit's bound of 528 cycles holds only while the fenced element's outputs find room downstream. |
| Protocol model | the silent-home half of the timeout rule is not modelled, the timeout cuts run one agent per line, and the pipeline model has two sets, so at most one row waits in its write buffer (`doc/coherence.rst`, Models). |
| Area | each slice keeps about 39,000 registers; every egress keeps a copy of its published credit per ingress (6,144 registers in the coherent build, 24,576 in pooling). |
