# Cochineal-SW

Cochineal-SW is a coherent chiplet switch delivered as a SystemVerilog IP. It
has 8 to 32 ports, each moving one flit per cycle in each direction, four
message classes (request, snoop, response, data) on one to four virtual
channels each, credit-based flow control with dedicated, protected and general
pools, and route-by-destination with adaptive choice among up to four
candidate ports. It is written for one 400 MHz clock on ASAP7.

```
             +------------------------------------------------------------+
  rx[p] ---->| ingress p: credit check, decode, route compute,           |
  crd[p] <---|   64-flit shared buffer, virtual output queues, errors     |
             +---------------+--------------------------------------------+
                             | VOQ heads            ^ grant
                             v                      |
             +------------------------------------------------------------+
             | allocator: output-first separable, class priority, iSLIP,  |
             |   age override, egress buffer credits                      |
             +------------------------------------------------------------+
                             |
             +------------------------------------------------------------+
             | flat crossbar, registered                                  |
             +---------------+--------------------------------------------+
                             v
             +------------------------------------------------------------+
  tx[p] <----| egress p: per-VC queues, downstream credits,               |
  crd[p] --->|   deficit round robin over classes, generated messages     |
             +------------------------------------------------------------+
  APB4 ----> registers: route table, weights, timeouts, error log, counters
```

## Builds

| Build | Ports | VCs per class | Flit | Fabric | Snoop filter |
|---|---|---|---|---|---|
| `csw_coherent` | 16 | 2 | 512 bits | flat crossbar | 128K entries (not built yet) |
| `csw_pooling` | 32 | 2 | 256 bits | three-stage (not built yet) | none |

Both come from `csw_top` through parameters. The test corners are 8 ports
with one VC per class and 256-bit flits, and 32 ports with four.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | package, primitives, units, top level and build wrappers, file lists |
| `include/` | C register header |
| `dv/` | top-level testbench, reference model, tests, unit testbenches, mutants |
| `model/` | Murphi models of the coherence protocol and the filter pipeline |
| `doc/` | specification (`interface.rst`, `coherence.rst`), unit notes, design review |
| `syn/` | timing constraints and flow settings |
| `tools/` | everything specific to the team's synthesis, layout, simulation and equivalence tools |

## Running

`make test` is the test command. CI runs `bash .ci/run`, which installs what
it needs and runs `make lint elab test`. `doc/flow.rst` lists every target,
and `tools/README.rst` says which tool runs each step.

## Measured results

| Figure | Build | Result | Target | Measured by |
|---|---|---|---|---|
| Zero-load latency, single-flit request, rx to tx | coherent | 5 cycles | at most 6 | `make dv-perf` |
| Zero-load latency, single-flit request, rx to tx | 8 ports, 1 VC | 5 cycles | none set | `make dv-perf` |
| Accepted load, uniform random unicast, four classes, sinks always ready | coherent | 83.7% | at least 80% | `make dv-perf` |
| Accepted load, same traffic | 8 ports, 1 VC | 89.0% | at least 80% | `make dv-perf` |
| Worst setup slack at 2.5 ns, slow corner, before placement | coherent | -247 ps (synthesis estimate) | 0 or better | `make synth` |
| Cells, coherent build without the filter | coherent | 806,250 | none set | `make synth` |

The latency and load figures come from the top-level testbench in the team
simulator. The synthesis figures come from one run of the full coherent build
without the snoop filter, which is not built yet. Neither the multistage
build nor the snoop-filter rate has been measured, because those units do not
exist yet.

## Known issues

| Item | Reason |
|---|---|
| Coherence slices (snoop filter pipeline, coherence tracker, snoop multicast) | not built yet. Every build routes as one without a filter: ID 63 by its route-table entry, messages to ID 62 malformed, caching reads not held, and the agent and filter register ranges answer with an error. |
| Ordering tracker | not built yet. Ordered messages take the first valid candidate, so a route-table write while a domain is in flight can reorder it (`route_update` fails in both builds and is listed as a known failure). |
| Multistage fabric and fencing | not built yet. The pooling build and `FABRIC = 1` stop at elaboration, so lint and elab cover only the coherent build and the flat corners. |
| Timing at 400 MHz | not met in the first synthesis run, -247 ps estimated with the worst path from the crossbar output register into the egress queue pointers. Place and route has not been run. |
| Coverage, formal and place-and-route targets | not built yet. |
| CI time | the three targets take longer than the ten minutes aimed at, mostly Verilator lint of the 32-port corner. |
| Coherence directed cases (`dv/tests/cases/coh_*.txt`) | written from the protocol models, not run, because the slices do not exist yet. |
| Tracker entry of an agent that never answers | an agent that receives a snoop copy and never answers keeps its tracker entry allocated, because copies already sent stay counted (see `coherence.rst`). |
| Protocol model run time | two of the four message-model cuts take close to the five minutes allowed, so a loaded machine can push them over. |
| Spending rule on tx | with the rule checked on every tx flit, the egress sometimes names the protected or general pool while the dedicated credit of the flit's VC, returned two cycles earlier, is held (seen at 8 ports in the error, link and contiguity tests). Every flit still has credit in the pool it names. The rule is checked in `credit_spend`, which passes on its seed, and in `credit_relink`, which fails in both builds and is listed as a known failure. |
| Mutant M03 | survives, and its equivalence proof (a reset value of the egress buffer's source field) was undecided after ten minutes, so the egress buffer's row does not run in CI. Two rows (M07, M11) are waived with their reasons in the table. |
| Protected-pool rate test | the top-level test that stalls a home with requests and measures the rate of its responses is not written yet. The pools are covered by the ingress unit tests. |
