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
what it needs and runs `make lint elab formal`, then `make test` once lint
has ended, and every row of the mutant table with the proofs of its
equivalent rows once the tests have ended. `doc/flow.rst` lists every target, and
`tools/README.rst` says which tool runs each step.

## Measured results

Each figure names the make target that measured it. Figures marked *CI
run* come from the log of `bash .ci/run` on commit 6f68d2f on eight cores,
whose RTL is that of commit 6ab61f0. The synthesis, layout and gate-level
rows name the commit of the RTL they measured. The other figures without a
CI mark come from the named target on the RTL of 43c531f, which differs
from 6ab61f0 only in the class order of the allocator outputs and the input
queues of the fabric elements, and the rows of the 32-port corner and the
filter rates outside `perf_filter_rate` in the coherent build from earlier
RTL, unless the row says otherwise.

| Figure | Build | Result | Target | Measured by |
|---|---|---|---|---|
| Zero-load latency, single-flit request that no slice handles, rx to tx | coherent | 5 cycles | at most 6 | `make test` (`perf_latency`, CI run) |
| Same | pooling | 10 cycles | at most 10 | `make test` (`perf_latency`, CI run) |
| Same | 8 ports, 1 VC | 5 cycles | none set | `make coverage` (`perf_latency`, Verilator, CI run) |
| Same | 16 ports, multistage | 10 cycles | none set | `make dv-perf DV_BUILDS=ms16` |
| Zero-load latency, single-flit caching read (`RD_SHARED`, `RD_OWN`) through its slice, rx to the home's tx | coherent | 19 cycles, target missed (5 for a read that no slice handles) | at most 6 | `make top-test TEST=perf_coh_latency BUILD=coherent SEED=80` |
| Accepted load, uniform random unicast, four classes, sinks always ready; no caching agent configured, so no caching read with its tracker entry and home round trip is in the load (`doc/interface.rst`, Performance) | coherent | 82.5% | at least 80% | `make test` (`perf_throughput`, CI run) |
| Same | pooling | 82.3% | at least 80% | `make test` (`perf_throughput`, CI run) |
| Same | 8 ports, 1 VC | 87.8% | at least 80% | `make coverage` (`perf_throughput`, Verilator, CI run) |
| Same | 16 ports, multistage | 81.8% | none set | `make top-test TEST=perf_throughput BUILD=ms16 SEED=32` |
| Same | 32 ports, 4 VCs, 512K filter | 84.9%, on an earlier landing's RTL | at least 80% | `make top-test TEST=perf_throughput BUILD=max32 SEED=32` |
| Accepted load with one of four middle elements fenced, against unfenced | pooling | 78.8% (65.0% against 82.5%) | at least 70% | `make test` (`perf_fenced`, CI run) |
| Same | 16 ports, multistage | 55.6% (45.7% against 82.2%) | none set | `make top-test TEST=perf_fenced BUILD=ms16 SEED=44` |
| Fewest request flits per cycle on any other tx over a 2,000-cycle window while one port takes no request | pooling | 0.68 | at least 0.4 (interface specification, Performance) | `make top-test TEST=fab_blocked_home BUILD=pooling SEED=46` |
| Same | 16 ports, multistage | 0.72 | at least 0.4 | `make test` (`fab_blocked_home`, CI run) |
| Same, 24 requests a port to the held port first, fewest over 500 cycles | 16 ports, multistage | 0.64 | at least 0.4 | `make top-test TEST=fab_blocked_deep SEED=47 BUILD=ms16` (pooling 0.63 with `BUILD=pooling`) |
| Filter Lookups per bank per cycle, burst of 120 Lookups a slice on a conflict-free stream | coherent | 1.00 (412 in 412 bank cycles) | 1 | `make top-test TEST=perf_filter_rate BUILD=coherent SEED=78` |
| Filter pipeline passes per bank per cycle, conflict-free caching reads with their whole flow, 40-cycle home round trip | coherent | 1.00 (0.33 reads) | 1 | same run |
| Same two figures | 32 ports, 512K filter | 1.00 and 1.00 | 1 | `make top-test TEST=perf_filter_rate BUILD=max32 SEED=78` |
| Filter pipeline passes per bank per cycle, Lookups of lines with no sharer, homes that send no snoop | coherent, 32 ports | 1.00, 1.00 (0.49 Lookups, each with its Complete) | 1 | `make top-test TEST=perf_filter_rate_nosharer SEED=81` with `BUILD=coherent` and `BUILD=max32` |
| Filter Lookups per bank per cycle, stream whose Lookups of a slice all fall in one sub-bank (not conflict-free) | coherent | 0.50 (0.95 passes on whole reads) | none set | `make top-test TEST=perf_filter_rate_onesub BUILD=coherent SEED=82` |
| Line and branch coverage of the RTL: 8-port build with its filter, the whole-fabric, fabric-element and slice-core testbenches | 8 ports, 16-port fabric | 99.6% of lines, 98.6% of branches, 5 of 5 required cover points hit | 90% each | `make coverage` (CI run) |
| Murphi models of the protocol and the slice pipeline | models | 7 checked cuts pass (the largest 576,642 states), and each of the 9 counterexample copies fails with its expected message | all | `make model` |
| Proofs of the units at small sizes | units | 26 proved: 19 unbounded, 6 bounded (at 7, 7, 8, 10, 12 and 56 cycles) and `csw_alloc.reserve2`, the waiting bound of aged pairs at 2x2 (30 cycles) | all | `make formal` (CI run) |
| Mutant rows (deliberate test bugs) and the proofs of the equivalent rows | units | 38 of 38 rows run: 32 killed, M03, M07, M11, M14, M21 and M30 proved equivalent by their proofs in the same run, none waived (M39 and M40 are the faults of the earlier M24 and M29, back on the lines that now do their jobs; `doc/flow.rst`, Mutants) | all killed, proved or waived, at most two waived | `make mutants` (CI run) |
| Layout estimate of setup slack at 2.5 ns, slow corner, whole build, high effort | coherent | -15 ps (RTL of commit b40ad29), inside an ingress, from an rx data register into a second-message register of its VOQs | 0 or better | `make synth` |
| Worst setup slack with estimated wires, same run | coherent | -532 ps | 0 or better | `make synth` |
| Cells (registers), same run | coherent | 3,026,432 (527,340) | none set | `make synth` |
| Layout estimate of setup slack, whole build, high effort | pooling | -32 ps (RTL of commit b40ad29), by the ingress's own estimate of its offer output `alloc_req_o`, which the first fabric stage allocates on in its arrival cycle | 0 or better | `make synth` |
| Worst setup slack with estimated wires, same run | pooling | -587 ps | 0 or better | `make synth` |
| Cells (registers), same run | pooling | 7,621,544 (1,184,591) | none set | `make synth` |
| Layout estimate of setup slack, a middle fabric element alone, inputs 500 ps into the cycle | pooling | +42 ps (-30 ps with estimated wires, 375,411 cells) on the RTL of commit 6ab61f0, the latest path from a queue's waiting flag into its input buffer's read address; with the pooling build's buffers and queue caps (`SYNTH_PARAMS="NUM_DEST=32 BUF_DEPTH=48 OUT_DEPTH=48 OUT_REQ_KEEP=10 OUT_QUEUE_CAP=12 OUT_OUTPUT_CAP=20"`) +138 ps (-90 ps, 386,006 cells). It was -65 ps (-145 ps, 372,531 cells) on commit 43c531f, from a queue's waiting flag through the grant's valid bit into another input's second-message registers | 0 or better | `make synth SYNTH_TOP=csw_fab_elem SYNTH_PARAMS=NUM_DEST=32` |
| Same, the fabric first stage alone, with its registered grant | pooling | +12 ps (-234 ps with estimated wires, 271,712 cells) on the RTL of commit 6ab61f0, the latest path from a room flag into the class order of another path, and with estimated wires from a registered credit into a room flag. It was +7 ps (-136 ps, 271,123 cells) on commit 43c531f, before aged grants had a charge of their own | 0 or better | `make synth SYNTH_TOP=csw_fab_first SYNTH_PARAMS="BUF_DEPTH=48 REQ_KEEP=10"` |
| Units placed and routed at WC and BC with every check passed, the reset timed as a registered input with recovery and removal, every port with a minimum and a maximum delay and no unconstrained endpoint | units | 34 of the 34 earlier units passed, each laid out alone on the RTL of commit 6ab61f0, which is also the RTL of every unit on b40ad29 (only `csw_top` differs); of the blocks added to the list, `csw_ingress` (coherent parameters, 78,829 cells), `csw_fab_first` (16 ports, 2 middle elements, one VC, 144,394 cells) and `csw_rst_sync` pass, and both `csw_fab_elem` blocks and `csw_slice` fail (see Layout). The port-delay check was run on these blocks only. `make pnr` was not run as one run | every unit | `make pnr-<module>` for each block of `make pnr` |
| Synthesized 8-port build with its 16K-entry filter, `coh_flows` from X, every control output known after reset | 8 ports | pass (1,583,971 cells, 3,533 cycles, 2,138 messages delivered), and `coh_capacity` seed 63, `order_class_stall` seed 52 and `stall_live_partner` seed 87 also pass at gate level, all on the RTL of commit 6ab61f0 | pass | `make gate-synth gate-test`, and `make gate-test GATE_TEST=<test> GATE_SEED=<seed>` |

The latency and load figures come from the top-level testbench. The
6-cycle target holds for requests that no slice handles and is missed by
caching reads, which add the round trip to their slice: the ingress holds
such a read until the slice has looked up the line, set the sharer bit and
opened the tracker entry. The accepted load was not measured with caching
reads from configured agents. A caching read
takes three passes through its bank (Lookup, the home's snoop, Complete), so
on whole read flows the filter carries about a third of a read per bank per
cycle. A conflict-free stream is defined in `doc/interface.rst`
(Performance). The synthesis figures are the synthesis tool's own: the
layout estimate counts wires, the clock tree and port buffers after its
repair, while the slack with estimated wires uses ideal clocks and wire
loads by fan-out before any repair (`doc/flow.rst`, Synthesis).

## Known issues

| Item | Reason |
|---|---|
| Timing at 400 MHz | `make synth` fails: by the layout estimate the coherent build misses 2.5 ns by 15 ps and the pooling build by 32 ps (plain `make synth`, high effort, RTL of commit b40ad29; -532 ps and -587 ps with estimated wires). In the coherent build the whole is timed across the unit borders, and the latest path runs inside an ingress from an rx data register into a second-message register of its VOQs. The pooling build has over 4 million cells, so each unit built apart is timed by its own estimate with a guessed share of the period at each port, and a unit's output that the receiver uses in deep logic in its arrival cycle is needed at 121 to 137 ps, less than a register and its port drivers take. Such borders miss there: the ingress offer into the first fabric stage (-32 ps), a last-stage element's output into the egress's fabric input (-23 ps), the egresses' credit figures into the ingresses' routing (-14 ps), the first stage's `out_meta_o` into a middle element (-9 ps) and its `path_idle_o` (-8 ps); inside units, a last-stage element's input registers into its read and free logic (-23 ps) and an ingress's timeout fix into its second-message registers (-19 ps). The fabric's copies of the class weights reach the elements' class order with 26 ps to spare in this run. The top registers every unit output that it combines before its own logic (the error responses of the credit stall, the room flags, the error events and the flit flags), so the error log and the flit counters take an event a cycle after the unit reports it. The interface gives that cycle only for the stall event of a class (`doc/interface.rst`, Credit stall). Forms of the ingress, the egress, the fabric elements and the first stage that take these paths were built alongside, but not landed: the ingress and element forms joined to the RTL of commit dd06f39 gave -35 ps in the coherent build, with the latest path in an egress whose RTL was unchanged. Runs of nearly the same RTL move by tens of picoseconds, so meeting the clock needs margin on every border, which the first stage's allocation on the offer, within the pooling build's 10-cycle zero-load path, does not yet have |
| Caching read latency | a single-flit `RD_SHARED` or `RD_OWN` takes 19 cycles from rx to the home's tx at zero load in the coherent build, against the requirements' 6 (`make top-test TEST=perf_coh_latency BUILD=coherent SEED=80`). The ingress holds the read until its slice has looked up the line, set the sharer bit and opened the tracker entry, and sends it only on the release, so the read carries the operation network, the slice pipeline with its filter RAM read and the verdict's way back. Meeting the target would need the read sent towards its home before its Lookup is done. For a read that misses into a full set that breaks the requirement to hold an allocating request until its back-invalidate responses return, and for the others it changes the order of a read against its home's snoop at the slice, which has not been designed or model-checked. The accepted-load target was not measured with caching reads from configured agents |
| Fabric queues per egress port | every element buffer keeps one queue per (class, egress port). A middle element of the pooling build synthesizes to 360,691 cells with 71,616 registers (`make synth SYNTH_TOP=csw_fab_elem SYNTH_PARAMS=NUM_DEST=32`; 446,149 and 89,928 before the ports left the queues) |
| Aged heads in the first stage | `csw_fab_first` reserves an input and a path for every aged head, pinned or not, as the allocator does, so an (input, path) pair that holds an aged head with room there whenever the path is free is granted within 432 cycles (`doc/fabric.rst`, Reservations in stage one; design review F-9 and F-10). The bound is per pair: where several aged heads of one input may take the same path, one of them is granted within it. Aged heads of different classes take turns on a pair, so a head that is the only aged head of its class at its port is granted within 1,728 cycles, and several aged heads of one class at one port have no bound per head. The middle and output elements bound an aged head at 11,520 and 1,440 cycles (`doc/fabric.rst`, Aged heads in the elements) only while it has room whenever its output is free, which a flood that holds its egress port at the port cap breaks. None of these bounds has a proof. Every top-level test checks it per pair with the stage's own terms (`csw_fab_first_wait_props`), and the unit tests `fab16_busy` and `fab16_unpinned` and the top-level `fab_aged_wait` check it from the ports |
| Aged heads in the multistage fabric | the aged classes of every allocator pair take turns, so an aged snoop or request is granted through the elements while other ports flood its egress with aged responses and data: in `fab_aged_class` (`make top-test TEST=fab_aged_class SEED=102 BUILD=<build>`, `AGE_LIMIT` 1 tick) the snoop and the request are on tx 30 and 46 cycles after rx in pooling and 32 and 23 in `ms16` (commit 1d1a456). The elements count ages in element ticks of eight timer ticks, so an element head turns aged up to eight times later than an ingress head (interface specification, Where requests meet). The specification gives per-stage bounds for such a head only while it has room whenever its output moves no message. In a flood of one egress the port caps and class shares of the element buffers take that room away, so no bound is stated for the case, and the test holds it to the flat crossbar's figure. No proof covers the per-stage bounds of the elements and the first stage |
| Unit borders | every signal between a port unit and a central unit leaves a register (`doc/fabric.rst`, Borders; `doc/allocator.rst`, The border). Two receivers still do more than a short decode: the first fabric stage allocates on the ingress offer in the cycle it arrives, because a register there would add a cycle to the pooling zero-load path, which is at its limit of 10; and after a pop the ingress looks up its new second message in the grant's arrival cycle, because a later lookup would stop a queue from being granted every cycle. The egress reads its fabric input, and the ingress its routing figures and its grant, in the arrival cycle too. The top registers each unit output that it combines before its own logic. The per-module estimate of the pooling build still shows these receivers' borders a few tens of picoseconds short (see Timing at 400 MHz) |
| Gate level | `make gate-synth gate-test` and the gate-level runs of `coh_capacity`, `order_class_stall` and `stall_live_partner` pass on the RTL of commit 6ab61f0. Tests that need the testbench's bind probes (the fabric monitor and the filter error probe) cannot run on a netlist |
| Layout | `make pnr` fails. Every module below `csw_top` other than `csw_fab` is in a block of its list (`syn/syn.mk`): units past 40,000 cells at reduced sizes, and the ingress, the slice, the first stage and the two fabric elements also whole at reduced sizes beside their parts, so that their own logic is laid out. Of the new blocks, both `csw_fab_elem` blocks (16 outputs with queue caps, 228,466 cells, and 8 outputs, 152,370 cells, one VC per class) routed but their equivalence was not proved, and `csw_slice` (8 ports, 16K-entry filter, 199,700 cells) stopped inside the flow; neither was mended. `csw_top` and the build wrappers have over a million cells at every size, and `csw_fab` is in no block, so the own logic of `csw_top` and `csw_fab` is timed only by `make synth`: in `csw_top` the registers and ORs between the units, the discard-slot turn and the tick counter, and in `csw_fab` the copies of the class weights, the age limit and the tick, the element tick counter and the `FENCE_EMPTY` logic. The shipped 192-entry tracker and the 16-port operation network have no layout of their own. A unit laid out alone times the reset as a registered input, but the reset tree of a whole build is laid out and timed by no target. `make pnr` was not run as one run on this RTL |
| Class order in the allocator | the deficit round robin of every allocator output costs area: `make synth SYNTH_TOP=csw_alloc SYNTH_PARAMS=GNT_REG=1` gives 116,241 cells on commit 6ab61f0 against 78,034 before the class order (`doc/allocator.rst`, Timing). The deficits are charged from the registered grant and the order is corrected for the current grant from candidates formed from registers, so the grant only selects. One case stays inexact for one cycle: a new round before a charge that leaves no class with deficit, which needs every class in debt of its weight or more. Aged grants can put any class in debt, so with steady weights it needs every weight at 2 or less (`doc/allocator.rst`, Class order). The class order costs the accepted load about two points: the results table gives this RTL's figures, against 83.8% in the coherent build and 83.4% in pooling before the class order |
| Class shares of the queue caps | the caps of the fabric's element buffers share each egress port's room among the classes present by weight (`doc/fabric.rst`, Queue caps). A class that is present but does not drain, such as requests for a port that accepts none, still counts in the sum, so the other classes then keep fewer flits for that port than the port cap alone would leave them: with requests of weight 8 beside data of weight 1, the data keeps 2 flits instead of 8. A class waiting at any input of a first-stage element counts on every path, also when its head is pinned to one path. The shares cost area: one queue-cap unit of the first stage has 11,962 cells against 5,975 before, mostly the select of a share for each of its 128 queues. The assertions check that a queue is open only below the queue cap, not that it is open only below its class's share |
| Port cap of the element buffers | `cap48e_bound` (`make unit-test UNIT=fab UNIT_BUILDS=cap48e`) fails: the queues of one egress port behind a fabric link reach 25 flits, where the fabric document gives 19 + 5 = 24 (Queue caps). The flag sees a grant two cycles late, so a single flit and a 5-flit message granted in the next cycle both pass it at 19 flits. The other ports then keep at least 15 flits of a 40-flit buffer, still more than the 11 flits of a credit loop |
| Class weights after a weight write | `class_weights_aged_low` (`make top-test TEST=class_weights_aged_low BUILD=min8 SEED=105`, and the same in the coherent, `ms16` and pooling builds) fails by 3.4 points: `CLASS_WEIGHT` 0x010101FF set after a setting of 0x01FFFFFF, with the switch drained between them, gives snoops and responses 1.2 to 1.3% each of a congested egress against 0.4%, and requests 95.4 to 96.6% against 98.8%. Every allocator output and the egress's own deficit round robin keep their deficits across a write of `CLASS_WEIGHT`, so the round left over from the old weights (255 flits each of snoops and responses in that run) runs on after the sources start again. The write takes effect at the egress only once that round has ended, in the flat builds after up to 770 flits granted into the egress in this case, and in the multistage builds after up to that many at each first-stage path and middle-element output on the egress's way (interface specification, Egress arbitration). The test's windows start 300 cycles after the restart, which may be before then. Clearing the deficits and the order in the cycle after a write mends the top-level shares on a copy of the RTL (worst 1.8 points in MIN8 and coherent), but that rule is not in the allocator document or the unit testbenches' models, and it is not made. Aged heads go ahead of the class order and are charged to their class with the debt cut at `MAX_MSG_FLITS` - 1, so a class of weight 1 from one rx port, whose head ages every 16 ticks, still gets a message every 16 ticks: with data messages of five flits that is about 1.9% against 0.13%, inside the 2 points. The 2 points at the reset `AGE_LIMIT` hold only for classes from one rx port each. `class_weights_large`, `class_weights_aged` and the allocator unit case `share_aged` count their windows from 300 cycles after a weight change, and `class_weights_random` takes up to three rx ports a class at the reset `AGE_LIMIT`, so these check more than the specification gives and could fail on a switch that meets it; they pass on this RTL. `class_weights_large` and `class_weights_aged` pass in all four builds (worst window 1.0 and 1.4 points) |
| Filter rate on other streams | the target is met on conflict-free streams. A stream whose Lookups in a slice fall in one sub-bank loses cycles to the write buffers: 0.50 Lookups and 0.93 passes per bank per cycle (`perf_filter_rate_onesub`, design review R3-2). Four sub-banks a bank would remove this. |
| Credit stall | only the class whose timer fired stalls (`doc/interface.rst`, Credit stall). A returned shared credit restarts the timer of every class that may spend it (design review B-2), and a class whose header has been short of credit for eight returned credits is held, so that a live partner's waiting message gets its credit within a bound (`doc/egress.rst`, Credit hold; design review B-4). When a held class's partner stops returning credit it can use, the hold lasts until that class stalls (4,096 ticks at the reset value of `CRD_TIMEOUT`), and meanwhile the other classes cannot spend the shared credit already held. Discards run at one flit per 8-cycle slot shared by all ports with a stalled class, and no slot is given while a port's two-entry queue of error responses is full, so draining is slow, and in the multistage fabric traffic for the stalled class holds element queues meanwhile. A discard takes the port's tx pick for its cycle. A class comes back only through its link, and `CRD_STALLED` shows a port with any stalled class, not which. The stall and the hold have no proof |
| Seed sweep | `make dv-seeds DV_SIM=verilator` ran `link_reset`, `order_link_cut`, `order_random`, `coh_reset` and `coh_random` on seeds 2000 to 2099 in the 8-port and the coherent build (1,000 runs) on the RTL of commit da606b7, and every run passed. It has not run on this RTL (registered borders, stall per class) |
| Design review | R3-2 (one-sub-bank streams) and R3-3 (the pipeline model holds one buffered row and no sweep) stay open. Of the fabric review, F-8 is met by registering the element's input link, which still misses by 27 ps with estimated wires inside its allocation cycle (see Timing); F-9 and F-10 give pinned and unpinned aged heads in the first stage their reservation and bound |
| Review of the registered borders | design review B-1, B-2 and B-3 are fixed, and B-4 (a message starved by single-flit traffic on a live partner) by the credit hold. A second review of this round's registers (B-5 to B-14) found one case that the documents allowed, a flit of a stalled class bypassing to tx in a discard slot (B-8), fixed by never bypassing a stalled class, and two out-of-date paragraphs (B-9, B-10), mended. `review_domain_paths` and `review_stall_bypass` pass; neither shows B-8 at the pins, and the assertion `StalledNoBypass` checks it in every top-level test |
| Ingress unit testbench | the cases `fast`, `second` and `fast_tmo` grant as the registered allocator may, with fast grants, second messages and grants of heads that time out before the grant arrives (`dv/README.rst`, Unit tests). The testbench predicts which heads are read ahead only for a lone head at an idle unit, so the fast path under load is checked for what it sends, not for being taken. Its model lowers an ordered domain's count after a head timeout at the latest cycle that the timeouts of one tick allow, so a wait-queue release can be predicted late: `ing16_fast_tmo` fails in this way on a copy of the RTL that never takes the fast path, which the allocator's rules allow, and passes on the shipped RTL (`make unit-test UNIT=ingress`) |
| Formal proofs | the receive credit pools are proved unbounded only with reduced allotments (12 credits in `make formal`, 15 with two VCs per class in `make formal-full`) and to 12 cycles from reset at the full 64. The ingress buffer slots are proved to 7 cycles, and induction did not close on them, not even at 8 slots. A fabric element (two inputs, four egress ports) is proved to 7 cycles in `make formal` and 8 in `make formal-full`, and its input buffer to 8 cycles (10 with two outputs), with no unbounded proof of either. The tracker timeout is proved to 56 cycles at two entries, and the tracker proof assumes the slice pipeline's side. Of fencing, the first stage's part (no new message into a fenced middle element) is proved unbounded at 16 ports given the ingress's header contract; that a fenced element empties is proved only as a 4-cycle drain step within 8 cycles, and its empty time (`EmptiesInTime`, 528 cycles at full size) is checked in the simulator only, because no proof reaches its bound. The reservations' bound is proved unbounded at 2x2 in `make formal` and at 3x3 only in `make formal-full` (887 CPU s). `csw_ingress_buf.vcs1` (202 CPU s) and `csw_fab_first.fence16` (172 s) are over the budget of about 150 s a proof in `make formal` (`dv/formal/README.rst`) |
| Mutants | M03's proof is unbounded only at 2 slots. The proofs of M30 and M11 are cut at a register and rest on rules of the ingress that the simulator checks in every top-level test (`StreamFollowsGrant`, and the four checks of `csw_ingress_err_props`) and no proof covers |
| Ordering | a caching read held for its slice makes every later ordered request of its port's request class wait, since the wait queue is per class (as the specification says). |
| Ordering model | the reference model decides at the header, as the interface specification says (Waiting for a tracker entry), and counts a message as possibly queued until its header, or that of a later ordered message of its port and class that came after its tail, is seen on tx. It knows that a message waited only when four other domains surely held whole routed messages at its header, so random runs do not catch a switch that makes a header wait behind a message still being received: `order_random` seed 2095 and `order_partial_wait` pass on the RTL before the wait-queue fix. `order_partial_header` (CI: coherent) fails on that RTL, in the model's checks and its own (`dv/README.rst`) |
| Tracker timeouts | after a write lowers `TRK_TIMEOUT`, entries opened before and after it can fall due together and be freed up to 12 ticks late; a stalled generated-response queue and a filter sweep also delay timeouts (`doc/coherence.rst`). |
| 32-port corner | CI runs `multiflit` and `protected_pool` with a 16K-entry filter and `coh_flows` with its 512K-entry filter; `make dv-test-full` runs every test with 512K. The testbench waits for the 512K sweep (about 4,100 cycles) after every reset, as the specification requires. Its Verilator `-Wall` lint is left to slang. `fab_blocked_home` passes there (0.72, `make top-test TEST=fab_blocked_home BUILD=max32 SEED=46`) and runs in `make dv-test-full` |
| Full list | `make dv-test-full DV_BUILDS="ms16 coherent"` passed whole on the RTL of commit 43c531f (commit d9a76fe): 58 runs in `ms16` and 91 in the coherent build. It was not run again on the RTL of 6ab61f0, where the fabric tests of `ms16` and the heavy-weight tests passed one at a time. In pooling, 18 tests of the fabric, the class weights and reset that CI leaves out passed there by `make top-test TEST=<test> BUILD=pooling SEED=<seed>` with their list seeds (`fab_blocked_home`, `fab_blocked_deep`, the four `fab_fence_` tests, `fab_all_pairs`, `fab_aged_wait`, `fab_aged_class`, `fab_hold_request`, `fab_timeout_grant`, `fab_reset_midflow`, `fab_input_fanout`, `fab_class_weights`, `class_weights_random`, `egr_class_weights`, `order_class_stall`, `reset_mid`). MIN8 runs its whole list in CI. The rest of the pooling list last passed whole on the RTL of commit 3f6944c, and the 32-port corner's list has never run whole (`dv/README.rst`; `doc/flow.rst`, CI, lists what CI leaves out of the lists) |
| Weak checks | `fab_aged_wait` never times its bound: in `ms16` and pooling (seed 50) every round's request was granted before it was older than `AGE_LIMIT`, so the 432-cycle bound of an aged pair was not reached, and the test does not check that the head aged. The assertion `QueueBelowCap` of the queue caps cannot fire, and `NoDebtClamped` of the class order follows from `FlagsAreDeficits` and `GrantFitsClass` and catches only a wrong clamp compare. The share model of the fabric element testbench leaves out the classes waiting at the sender, which makes its progress check stricter than the fabric document. `fab_blocked_deep` in pooling reports, without checking it, that the rx partners held no request credit in 1,761 to 2,000 of 2,000 cycles. A comment in `csw_fab.sv` gives a credit loop of 6 cycles where the fabric document gives 7 |
| Verilator without its DFG pass | the whole-fabric unit testbench built with `-fno-dfg` stops on the one-hot grant assertion of `csw_prio_arb` in all four of its coverage runs. Verilator sees the arbiter's prefix levels as a combinational loop through one variable (UNOPTFLAT), which lint removes by splitting the array (`lint/waivers.vlt`) and which the simulation builds leave to the DFG pass. The cause was not traced further, so the simulation builds keep that pass |
| CI time | eight cores: `bash .ci/run` in a fresh clone of commit 534dea7 with an empty HOME and nothing else running passed in 27 minutes of wall time (1,595 s) and 95 CPU minutes (lint 431, elab 25, `make formal` 432, `make test` 4,278 and `make mutants` 558 CPU seconds), with 298 tests passed, 0 failed, and 38 of 38 mutant rows killed or proved; the same run of commit 1a12287 took 51 minutes and 163 CPU minutes, and the simulator's CPU time varies by up to about 2.4 times between identical runs, so a run can pass the half hour aimed at. The Verilator pass over pooling and the 32-port runs, one at a time, are serial stretches (`doc/flow.rst`, CI). Two cores: a whole `bash .ci/run` of commit 8e1b066 pinned to two cores (`taskset`, two jobs from `nproc`) ended lint, elab and the proofs in 13 minutes, and was stopped 52 minutes into `make test`, with `dv-test`, one simulation at a time, only on its second build, so it was on course to pass 100 minutes. `make test` of commit 2c66f57, with two simulations a part, ran alone on two cores with the job counts that `.ci/run` gives there: its pooling batch of four runs took 50 minutes, and 72 minutes in the coverage part and `dv-coh` had ended and `dv-test` was on its coherent batch, with its `max32f16` batch (363 CPU seconds on eight cores) still to run, when it was stopped at the session's end. With lint's 13 minutes, the rest of `dv-test` and about 7 minutes for the mutant rows (790 CPU seconds on eight cores), a whole two-core run would take about 105 minutes, over the 100 allowed. This is an estimate from those runs: no whole two-core run was made of commit 6f68d2f, which adds the heavy-weight tests to MIN8, one of them to the coherent subset and their unit cases. The 32-port batches run one at a time, and beside the other parts on two cores each pooling run got about a third of a core, so these batches (about 1,600 CPU seconds) are the longest stretch. Two cores stay a known miss until a whole run there passes well inside 100 minutes. Giving the 32-port batches priority over the other parts on two cores, or fewer of their runs, was not tried |
| Fencing | the empty bit's bound of 528 cycles holds only while the fenced element's outputs find room downstream and downstream queues below their caps. |
| Protocol model | the silent-home half of the timeout rule runs in one cut only, the timeout cuts run one agent per line, and the pipeline model has two sets and no sweep, so at most one row waits in its write buffer (`doc/coherence.rst`, Models). |
| Reset at the pins | the output registers clear only at clock edges, but at the first edge after `rst_ni` falls they load what the logic behind them presents, and that logic is cleared asynchronously. If `rst_ni` falls too shortly before that edge for the clear to have settled, the registers can take a partly cleared or metastable value for that one cycle (`doc/interface.rst`, Reset and link start, which has the partner ignore that cycle). A synchronous assertion of the logic's own reset would remove the window, but the logic would then need the clock to enter reset |
| Messages at a link drop | a message that wins the tx pick in the cycle in which the partner's `link_ready_i` falls is presented two cycles later, in the cycles that the partner ignores, and is lost with the link as the specification says (Reset and link start). The switch samples the level in a register and cannot hold such a message back without undoing the pop of its header |
| Review of the snoop `txn_id` match | design review S-2 to S-5 are closed by rules in the coherence specification (one route candidate for a configured agent's node, no `RD_CUR` or `WR_POSTED` from a configured agent's node ID, the `txn_id` rule per line and across an agent's reset). The switch does not check the first two. `sf8_posted_txn` and `sf16_posted_txn` (`make unit-test UNIT=sf`) send a `WR_POSTED` from a configured agent's node under its open read's `txn_id`, which these rules put outside the protocol, and fail: the line hangs |
| Area | each slice keeps about 39,000 registers; every egress keeps a copy of its published credit per ingress (6,144 registers in the coherent build, 24,576 in pooling) and about 2,300 cells for the credit stall; every ingress and slice keeps a copy of the route table (25,600 registers in the coherent build, 49,152 in pooling). |
