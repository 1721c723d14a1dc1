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
| `syn/` | timing constraints and flow settings |
| `tools/` | everything specific to the team's synthesis, layout, simulation and equivalence tools |

## Running

`make test` is the test command. CI runs `bash .ci/run`, which installs what
it needs and runs `make lint elab test`, then the mutant rows of the units
listed in the Makefile. `doc/flow.rst` lists every target, and
`tools/README.rst` says which tool runs each step.

## Measured results

| Figure | Build | Result | Target | Measured by |
|---|---|---|---|---|
| Zero-load latency, single-flit request, rx to tx | coherent | 5 cycles | at most 6 | `make dv-perf` |
| Zero-load latency, single-flit request, rx to tx | pooling | 9 cycles | at most 10 | `make dv-perf` |
| Zero-load latency, single-flit request, rx to tx | 8 ports, 1 VC | 5 cycles | none set | `make dv-perf` |
| Zero-load latency, single-flit request, rx to tx | 16 ports, multistage | 9 cycles | none set | `make dv-perf` |
| Accepted load, uniform random unicast, four classes, sinks always ready | coherent | 83.7% | at least 80% | `make dv-perf` |
| Accepted load, same traffic | pooling | 89.1% | at least 80% | `make dv-perf` |
| Accepted load, same traffic | 8 ports, 1 VC | 89.0% | at least 80% | `make dv-perf` |
| Accepted load, same traffic | 16 ports, multistage | 90.1% | none set | `make dv-perf` |
| Accepted load, same traffic | 32 ports, 4 VCs | 88.0% | at least 80% | `make top-test TEST=perf_throughput BUILD=max32` |
| Accepted load with one of four middle elements fenced, against unfenced | pooling | 78.3% (69.7% against 89.1%) | at least 70% | `make dv-perf` |
| Accepted load, single-flit messages only (information) | coherent | 79.5% | none set | `make dv-perf` |
| Filter lookups per bank per cycle, conflict-free address stream | coherent with filter | 1.00 | 1 | `make dv-coh` (`perf_filter_rate`) |
| Layout estimate of setup slack at 2.5 ns, slow corner, coherent build without the slices | coherent | +40 ps | 0 or better | `make synth` |
| Worst setup slack with estimated wires, same run | coherent | -630 ps (ingress) | 0 or better | `make synth` |
| Cells, same run | coherent | 809,405 | none set | `make synth` |
| Setup slack of one slice core alone, before layout | coherent size | +67 ps | 0 or better | `make synth SYNTH_TOP=csw_slice_core` |

The latency and load figures come from the top-level testbench in the team
simulator, on traffic that no slice processes, as the targets are defined.
The fenced figure of the 16-port multistage build (54.2% of its unfenced
load, one of two middle elements fenced) has no target. A caching read is
linked into its output queue only when its slice releases it, so it adds the
round trip to its slice: the slice core alone takes 4 cycles from accepting a
Lookup to releasing it (`doc/slice.rst`), and the operation network adds its
queue stages in both directions. That round trip was not measured at the top
level. The synthesis figures come from one run of the coherent build without its
slices; the run of the full build with its four slices and
their SRAM macros was stopped by the machine for lack of memory after 13
minutes, so its timing is not measured.

## Known issues

| Item | Reason |
|---|---|
| Timing at 400 MHz | met only by the synthesis tool's layout estimate of the build without the slices; with estimated wires the ingress (-630 ps, free-slot pick into the error queue), the egress buffer (-420 ps), the egress credit flags (-412 ps), the ingress VOQ (-329 ps) and the allocator (-95 ps, the ingress's `aged` compare in front of it) miss. Alone, the first stage of the multistage fabric misses by 425 ps and the multicast engine by 11 ps. The full coherent build with its slices was not synthesized (out of memory). Place and route (`make pnr`) is not built. |
| Protected-pool rate at 8 ports | `protected_pool` in the 8-port build sees 32.7 snoop, response and data flits per 40-cycle round trip where the specification gives at least 33; the tx link idles while the switch holds protected credit (known failure). |
| 16-port multistage `link_reset` | the switch counts one more poisoned-data error than the model (128 against 127) on seed 28; not analysed. The test is outside the CI subset of that build and runs in `make dv-test-full`. |
| Filter in the unicast tests | the coherent and 8-port test builds run the main-path tests without their filter, and the coherent tests run in the same builds with the filter (`make dv-coh`). With the filter on, `perf_latency`, `perf_throughput`, `random` and `order_full` fail in the coherent build, because they start during the filter's sweep or use reads that a slice holds, and `random` seed 16 drops an ordered poisoned message as unroutable; not analysed further. |
| 32-port corner | CI runs 13 of its tests and the 16-port multistage build 8 (`make dv-test-full` runs the whole list). The coherent tests do not run with its 512K-entry filter. Its Verilator `-Wall` lint is left to slang because it takes about 14 minutes. |
| CI time | `bash .ci/run` took 33 minutes on this 8-core machine (with other work running), against the ten minutes aimed at; from the CPU times in `doc/flow.rst` about one and a half to two hours are expected on 2 cores, which is not well inside the two-hour limit. |
| Filter-rate measurement | `perf_filter_rate` counts releases while the homes hold the reads, without the home and link latencies of design review row DR-10. |
| Tracker timeouts | when all 192 entries of a slice expire together, the scan frees the last up to about 12 ticks after the specification's bound of `TRK_TIMEOUT + 2` ticks. |
| Ordering | a caching read held for its slice makes every later ordered request of its port wait, since the wait queue is per class; a domain pinned to an egress whose partner returns no credit is not timed out. |
| Fencing | the empty bit's bound of 528 cycles holds only while the fenced element's outputs find room downstream; 670 to 874 cycles were seen, and about 1,500 behind a blocked port. |
| Mutants | 26 rows run in CI: 22 killed, M03 and M14 proved equivalent, M07 and M11 waived. M21 (ordering wait queue) and M30 (fabric first stage) survive with no proof, so those units' rows are not in CI; the slice rows (M31 to M34, M38) are killed by their tests but not yet in `MUTANT_UNITS`. M03's proof is unbounded only at 2 slots and bounded to 8 cycles at 64. |
| Coverage and formal targets | not built. |
| Protocol model | the silent-home half of the timeout rule is not modelled, and the timeout cuts run one agent per line (`doc/coherence.rst`, Models). |
| Area | the fabric element buffers are 64 flits where about 16 cover the credit loop, and each slice keeps about 25K flops of tracker state and the operation network 16K. |
