# Rizhao-SCC

Rizhao-SCC is a scoped-coherence cache hierarchy for a 16-CU data-center GPU,
written in SystemVerilog. It sits between the compute units' load-store ports
and four AXI4 memory ports: sixteen write-through L1 data caches, a
credit-based crossbar, eight write-back L2 banks with atomics, and an APB4
control block, all on one clock.

```
 CU 0 ... CU 15 load-store ports                          APB4
   |         |                                              |
 rz_l1 ... rz_l1      16 KiB, 4-way, 16-line WCB,         rz_ctrl ── irq_o
   |         |        32 miss entries
 +---------------------------------------------+
 | rz_xbar   requests 16 x 8, responses 8 x 16  |
 |           normal and reserved lanes, credits |
 +---------------------------------------------+
   |    |    |    |    |    |    |    |
 rz_l2_bank x 8       64 KiB, 16-way, 64 MSHRs, atomic unit
   \____/    \____/    \____/    \____/
 rz_mem_port x 4      AXI4 masters, 256-bit, write-back queue
```

## Features

- One configuration struct (`rz_pkg::rz_cfg_t`): 2 to 16 CUs, 1 to 8 banks,
  request and response structs as type parameters.
- L1: 16 KiB, 4-way, 64-byte lines, write-through with no allocate on a store
  miss, one load hit per cycle, one-cycle flash invalidate, 16-line
  write-combining buffer with byte masks, high-water and age drains, 32 miss
  entries with hits under misses, no-install marking of fills in flight, a
  drain engine with the snapshot rule, per-bank issue and agent-scope release
  and acquire handling, and the all-bank system fences around ordered
  system-scope atomics. A fence leaves as one flit to every bank whose
  queue head it is and that has a credit, so a promoted fence reaches the
  flag's bank at once.
- Crossbar: per-pair crosspoint buffers with credits on both networks,
  counted by the senders and returned as registered pulses, a reserved lane
  for drain traffic with two request slots per pair, round-robin
  arbitration, two cycles each way. A request flit carries a bank mask,
  with several bits only for a fence. Each bank column and CU row decodes its
  own senders' valids, and a free crosspoint entry loads the incoming flit
  on every cycle, so a push only sets a valid bit. A crosspoint keeps only
  the fields its lane carries, and the normal lane is one entry deep by
  default (`xbar_depth`), so the buffers hold 307,200 bits at 16x8.
- Registered unit boundaries: every signal between two units leaves a flop
  of the sender or enters a flop of the receiver with no logic in front of
  it, and no path runs through a unit, so each unit is timed alone with its
  own logic and one wire in any cycle that crosses a boundary.
- L2 bank: 64 KiB, 16-way, write-back, write-allocate without fetch, byte
  dirty masks with partial lines, four data sub-banks with a write-retire
  buffer, 64 MSHRs with ordered target lists, writes acknowledged on joining a
  list, retry at the crosspoint head with owed MSHRs handed out round-robin,
  reads of a partial line that merge the fill under the dirty bytes, fill
  beats written into a per-MSHR fill-line RAM outside the pipeline with the
  line installed by the replay of its first target, and an
  atomic unit (add, signed and unsigned min and max, exchange,
  compare-and-swap, load and store, 4 and 8 bytes) with same-line forwarding.
- System scope at the banks: a walk engine in every bank (flush, invalidate)
  that runs beside traffic, holds the ways of its set until it has visited
  them and revisits ways with a fill in flight, system fences that walk every
  bank and drain the memory ports, system-scope atomics that read their line
  from memory and write their result through, and round-robin walk turns so
  that every wait for the engine is bounded.
- Memory port: AXI4 reads on one ID per MSHR with out-of-order and interleaved
  data, write-back queue freed at the last W beat, a 128-entry
  outstanding-write table, reads held behind write-backs of the same line, and
  per-bank drains.
- Control: APB4 registers for identification, build configuration, WCB
  thresholds, sticky error status with the first error's address and source
  and per-port and per-CU error bits, the interrupt enable, the maintenance
  command (flush, invalidate-all) that runs beside traffic, and writable,
  wrapping event counters for promotions, drain commands and evictions of detector
  entries with pending CUs. `sw/rz_scc_regs.h` is the C register header.
  The control block has a reset of its own that asserts and releases just
  after clock edges, so an APB master that is not reset with the block sees
  `PREADY`, `PRDATA` and `PSLVERR` change only at clock edges.
- Scope-mismatch detector, one slice per bank, looked up in the tag stage
  beside the L2 tags: per-half pending, writer and seen masks, eviction wait,
  fresh drains, drain commands and drain-done on the reserved lanes, and a
  promotion buffer that releases parked acquires oldest first. The L1
  flash-invalidates before it delivers a flagged response.
- Verification: a C reference model over DPI that checks the three rules of
  the memory model, a SystemVerilog top-level testbench with an AXI memory
  model of 200 cycles latency, unit testbenches, rumur models of the promotion
  protocol, a mutant table, line, branch and cover-point coverage, and
  SymbiYosys proofs of five property sets whose concurrent twins run in the
  unit tests.

## Measured results

Each figure names the make target and test that printed it. The simulation
figures come from one passing run of `bash .ci/run` on a clean clone of this
tree's RTL and tests.
The two model figures come from runs of `make model`, which is not part of
CI, and the reference model's search figure from a run of
`make model-mixed-sweep`, which is not part of CI either.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L1 miss that hits in the L2, no other traffic, 2x1 and 4x2 | at most 20 cycles | 16 cycles (13 before the registered unit boundaries) | `make test-top`, test `latency` |
| L2 hits from all 16 CUs, each line drawn uniformly at random from a warmed footprint that fits in the L2, read only, 16x8 | at least 85% of 8 lines per cycle | 99.4% (7.96 per cycle) | `make test-top`, test `l2_hit_random` |
| same with 30% stores | at least 85% | 94.9% (7.59 per cycle) | `make test-top`, test `l2_hit_random` |
| L2 read hits, each CU streaming its own lines, 16x8 | at least 85% | 87.1%, and 86.5% with 30% stores | `make test-top`, test `dr11_throughput` |
| Promoted acquire, 16 dirty lines in the releaser's WCB, all in the flag's bank, 16x8 | at most 112 cycles (48 plus 4 per dirty line) | 106 cycles | `make test-top`, test `promo_latency` |
| same, spread over all eight banks, 16x8 | at most 112 cycles | 61 cycles | `make test-top`, test `promo_latency` |
| Promoted acquire with 0, 1 and 8 dirty lines, worst layout, 16x8 | at most 48, 52 and 80 cycles | 31, 46 and 74 cycles | `make test-top`, test `promo_latency` |
| Promoted acquire fence after a relaxed atomic read of the flag, 0, 1, 8 and 16 dirty lines, worst layout, 16x8 | at most 48, 52, 80 and 112 cycles | 32, 47, 75 and 107 cycles | `make test-top`, test `promo_latency` |
| Promoted acquire with 4 dirty lines in the flag's bank while 15 CUs stream load misses into it, 16x8 | bounded (the watchdog) | 41 to 52 cycles over seven rounds, four of which had all 64 MSHRs busy while the acquire waited, 53 to 64 reads outstanding | `make test-top`, test `promo_drain_mshr_full` |
| Promoted acquire whose drain snapshots a line given up on the normal lane behind the releaser's own refused load, MSHRs full, 16x8 | bounded (the watchdog) | 24 of 24 rounds met the case, 16 with the load still refused at the drain; at most 341 cycles for a given-up line and 328 when the line was snapshotted, with memory reads held by the test until the drain command, and 47 cycles for the other line | `make test-top`, test `promo_drain_normal_lane` |
| Acquire atomic that needs no promotion, against a relaxed atomic to the same bank, every bank, 16x8 | no more than the atomic | 17 against 17 cycles | `make test-top`, test `promo_acquire_latency` |
| Eight acquires at once from one CU, against eight relaxed atomics, 16x8 | reported only | 36 against 24 cycles | `make test-top`, test `promo_acquire_latency` |
| Read misses from all 16 CUs over 16 MiB, 200 cycles of memory latency, 16x8: AXI R channel busy, per port | full (one beat per cycle) | 94.3% to 96.1%, 1.91 lines per cycle in all | `make test-top`, test `miss_stream_reads` |
| same, per bank: MSHRs in flight, MSHR lifetime, lines per cycle | reported only | 55.8 to 58.5, 239 to 244 cycles (232 to 237 of them in memory), 0.234 to 0.242 | `make test-top`, test `miss_stream_reads` |
| same with 30% stores: R channel busy, W channel busy, per port | reported only | 92.1% to 95.5%, 21.2% to 23.0% | `make test-top`, test `miss_stream_stores` |
| same, all 16 CUs into one bank: R channel of its port, MSHRs in flight, lines per cycle | reported only | 52.5%, 60.5, 0.263 | `make test-top`, test `miss_stream_one_bank` |
| Read misses from 16 CUs into one bank, 200 cycles of memory latency | 0.25 lines per cycle (two banks per 256-bit port) | 0.279, and 0.277 with 30% stores (0.181 and 0.190 before fill beats left the pipeline) | `make test-l2`, test `miss_stream` |
| Atomics to one word from 16 CUs, one bank | one per cycle | 256 in 267 cycles | `make test-l2`, test `atomic_rate` |
| Full-line load of a partially written line after an agent release, 2x1 and 4x2 | reported only | 254 and 257 cycles, one memory read and no memory write | `make test-top`, test `partial_line_read` |
| Walk's wait on one way under a miss stream that reuses it | at most 1,536 cycles | 124 cycles | `make test-l2`, test `walk_starve` |
| same, with fills of 700 to 900 cycles into every way of the set | at most 1,536 cycles | 857 cycles | `make test-l2`, test `walk_way_reuse` |
| System requests from 8 CUs to one line under a miss stream | at most 15 walks of other CUs ahead | 8 walks (1,518 cycles) | `make test-l2`, test `sys_starve` |
| Flush and invalidate-all under random traffic, 2x1 and 4x2 | reported only | up to 1,835 and 3,459 cycles | `make test-top`, test `maint_traffic` |
| Memory port with 200 cycles of latency, two banks | 0.5 lines per cycle | 0.500 reads, 0.500 writes | `make test-mem`, tests `bw_read`, `bw_write` |
| Crossbar, accepted flits per bank per cycle, 16x8, one-entry normal lane | one | 1.000 | `make test-xbar`, test `throughput` |
| Crossbar buffer bits at 16x8 (payload of every crosspoint, both networks) | reported only | 307,200 with one normal and two reserved request entries per pair, against 448,896 with full flits and two entries in each lane | counted from the RTL, and checked with Yosys `stat` on one bank column and one CU row (323,384 flops in all) |
| RTL line and branch coverage over the unit and 2x1 and 4x2 top-level tests | at least 90% per module, unit and whole | 3,005 of 3,011 lines and 1,152 of 1,158 branches in all from 339 test runs, every module at 100% but `rz_l1_issue` (99.0% of lines, 96.4% of branches), `rz_l1_miss` (99.3% of lines, 98.7% of branches), `rz_l1_wcb` (98.2% of lines, 95.8% of branches) and `rz_xbar_req_bank` (111 of 112 lines, 29 of 30 branches, the missed point not yet looked at), with the exclusion rules of `dv/cov/exclusions.txt`, each with its reason | `make coverage` |
| Cover points of the test plan | every one hit | 70 of 70 hit, none known (`l2_walk_retry_pending_c` left the plan, proved unreachable by `make formal`, set `walk`) | `make coverage` |
| Formal property sets | pass | 6 of 6: crossbar and walk engine unbounded, MSHR file, tags, detector and memory port bounded to depth 13, 12, 18 and 12 | `make formal` |
| Promotion protocol, message model, with credits at lane depths 1 and 2 | passes | 2,383,040 states at depth 1 and 1,538,416 at depth 2, in two runs each | `make model` |
| Promotion protocol, pipeline model | passes | 81,559 states | `make model` |
| Reference model's order search of mixed blocks, `sys_mixed_words` seeds 1 to 10, 4x2 | every search decided within 1,000,000 steps | all decided, at most 24,041 steps (0.07 s) in one search with `+waves=8 +ops=80`, and 1,634 steps with `+check_memory=1` | `make model-mixed-sweep` |
| `bash .ci/run` on a clean clone, 8 cores | 30 minutes | 20 minutes (1,199 s), 598 passed, 0 failed, with nothing else running; about 8,800 s of CPU (build 4,702 s, tests 1,927 s, mutants 1,189 s, elab 443 s, formal 332 s, lint 169 s, coverage 8 s); at most 17.7 GB in use on the machine, in the build stage | `bash .ci/run` |

## Using it

The top is `rz_scc` in `rtl/top/`, configured by one `rz_pkg::rz_cfg_t`
parameter, and `rz_scc_build` sets the same build from integer parameters.
`rtl/rz_scc.f` lists every file. The ports and registers are specified in
`doc/interface.rst`, the units in `doc/microarchitecture.rst`, and the review
findings with their tests in `doc/design_review.rst`.

```
make build     # every simulation binary: top-level 16x8, 4x2 and 2x1, and the unit testbenches
make lint      # Verilator -Wall and slang on the 16x8x256, 4x2x64 and 2x1x64 builds, and the detector's builds
make elab      # Yosys on the 16x8x256 build: no latch, combinational loop, undriven or multiply driven net
make test      # unit tests, reference model tests and top-level tests
make mutants   # deliberate one-line RTL faults against their tests
make coverage  # line, branch and cover-point coverage of the RTL (dv/cov/README.rst)
make formal    # SymbiYosys proofs at small sizes (doc/formal.rst)
make model     # rumur models of the promotion protocol (not part of CI)
make synth     # Yosys and OpenROAD on ASAP7 at 400 MHz, unit by unit, placed, with port budgets (not part of CI)
make pnr       # the stock OpenROAD flow to a routed layout, unit by unit (not part of CI)
make gls-reset # netlist of the 2x1x64 build from X in Icarus (not part of CI)
make gls-test  # one top-level test on the 2x1x64 netlist in Verilator (not part of CI)
```

The builds are named CUs x banks x detector entries. 4x2x64 and 16x8x256 sit
at both ends of the tested ranges, and 2x1x64 is the bring-up build.

Make runs one job per core unless it is given `-j` or `JOBS=n`. Every test is
its own make target that leaves a `.result` file under `build/`, so builds,
unit tests and top-level tests share the same job slots, and each test still
prints its own `PASS`, `KNOWN` or `FAIL` line. The Verilator builds compile their
C++ with `-O1` (`VERILATOR_OPT`) instead of Verilator's default `-Os`,
except the bank unit testbench, which is built at `-O0` (`L2_VERILATOR_OPT`)
because that costs less in compile time than it loses in its short tests.
The top-level builds group their many small C++ files into larger units
(`--output-groups`), because every file loads a precompiled header of over
100 MB. The unit testbenches compile through an object cache under
`build/objcache` (`dv/mutants/objcache.sh`), which lets a mutant build reuse
every object whose C++ did not change. A single test can be picked with the
fragment's variables, for example `make test-l2 L2_TESTS=walk_flush` or
`make test-top TB_CONFIGS=4x2`.

The test command is `make test`. CI runs `bash .ci/run`, which builds every
binary with lint and elab beside the builds, then runs `make test`,
`make mutants` and `make coverage` side by side, and then `make formal`. It
prints the time, CPU time and peak memory of each stage and ends with one
`N passed, N failed` line. It needs Verilator 5.052, slang, Yosys with
`read_slang`, SymbiYosys and Icarus Verilog on the path. Icarus runs `make test-retire`, the
write-retire buffer's testbench, because a four-state simulator shows an X
that Verilator reads as zero.

## Synthesis and layout

`make synth` synthesizes each unit whole at the default 16x8 build with Yosys
and `read_slang`, in parts of one module each so that no Yosys run needs more
than a few GB, and links the parts in OpenROAD. The unit is placed globally,
its wires are estimated from that placement (`estimate_parasitics
-placement`), and it is buffered, sized and timed at the slow corner (SS,
0.63 V, 100 C, RVT) against a 2.5 ns clock with 100 ps of setup uncertainty
for clock skew and jitter. RAMs over 4,096 bits are black boxes with the
fakeram's timing. Every unit port has an input or output delay from one
budget rule (`syn/budget.tcl`): a tenth of the cycle goes to the wire between
two units, and the rest is split by whether each side of the port is a flop
or logic. `doc/synthesis.rst` gives the rule, the class of every port and the
details below.

| Unit | Cells | Worst setup slack | Total negative slack | Worst path | How far it ran |
|---|---|---|---|---|---|
| `rz_ctrl` | 5,086 | +102.9 ps | 0 | APB address decode to an event counter | `make synth SYN_UNITS=rz_ctrl`, finished |
| `rz_mem_port` | 54,645 | +17.1 ps | 0 | read hazard check to the parked-read mask | `make synth SYN_UNITS=rz_mem_port`, finished |
| `rz_l1` | 245,008 | +0.6 ps | 0 | the issue stage's pick register through the miss-entry read to the flit register | `make synth SYN_UNITS=rz_l1`, finished |
| `rz_xbar`, CU row (`rz_xbar_rsp_cu`) | 23,560 | +281.9 ps | 0 | a FIFO's head valid to the response register | `make synth SYN_UNITS=rz_xbar`, finished |
| `rz_xbar`, bank column (`rz_xbar_req_bank`) | 158,634 | +99.1 ps | 0 | the bank's ready to the offer register's load enables | `make synth SYN_UNITS=rz_xbar`, finished |
| `rz_xbar`, glue | 28,961 | no timed path | 0 | only wires between the parts | `make synth SYN_UNITS=rz_xbar`, finished |
| `rz_l2_bank` | 363,491 | -1,862.9 ps | -7.2 us | row stage's way written in M, through D's row bypass and tag compare, to the tags' line state | `make synth SYN_UNITS=rz_l2_bank`, after `repair_design` |

The row of `rz_ctrl` was measured on the RTL with the L1's bank masks and
the control block's own reset, and the rows of `rz_l1` and the crossbar on
their current RTL, one unit at a time with the make targets given, and so
were the memory port and the bank, whose detector slice now writes its
table in M. The units are timed with registered boundaries, and every
port group of every unit meets its budget, so what is left are paths inside
the units. The L1 meets 400 MHz after `repair_timing`, but after
`repair_design` it is still at -233.1 ps on 494 endpoints, so its margin
rests on `repair_timing` (`doc/synthesis.rst` lists those paths). The crossbar is timed by its parts because it does not
fit one OpenROAD run here (`doc/synthesis.rst`, Crossbar by parts), and its
glue is only wires now that each column gets its own bits of the bank masks
and each row decodes its own senders. The bank misses inside its own logic,
and its `repair_timing` was stopped before it finished. Yosys maps the L1's
parts to 53,692 cells for `rz_l1_issue`, 52,448 for `rz_l1_miss`, 45,111 for
`rz_l1_wcb`, 39,511 for `rz_l1_array`, 21,217 for `rz_l1_front` and under
6,000 for each of the others, and the bank's to 84,046 for the detector
slice, 47,952 for `rz_l2_mshr`, 45,929 for `rz_l2_tags`, 39,669 for
`rz_l2_data` and under 27,000 for each of the others.

`make pnr` takes a unit through the stock OpenROAD flow in `$FLOW_HOME` from
one `syn/pnr/config.mk` and one SDC, with `CORNERS = WC BC` and separate
minimum and maximum port delays from the same budget rule, and
`syn/pnr_report.py` prints one line per run. A run passes with every net
routed, no DRC violation from the detailed router, and no negative setup or
hold slack at either corner. The runs go in parallel, each under a memory
cap, and `doc/layout.rst` describes the flow, the plan and every run. Each
run below timed its ports from the clock tree. Rows marked "earlier" were
made before the latest flow changes, which do not touch their settings or
their RTL.

| Run | Size | Cells | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Unrouted | Result | Target |
|---|---|---|---|---|---|---|---|---|---|---|
| `rz_ctrl` | default | 5,278 | +422.8 ps | +5.6 ps | +511.7 ps | +15.6 ps | 0 | 0 | pass (earlier) | `make pnr PNR_RUNS=rz_ctrl` |
| `rz_reset_sync` | default | 109 | +939.2 ps | +21.3 ps | +1,019.0 ps | +22.7 ps | 0 | 0 | pass | `make pnr PNR_RUNS=rz_reset_sync` |
| `rz_l2_walk_turn` | default, placeholder port budget | 699 | +594.5 ps | +84.6 ps | +795.1 ps | +27.8 ps | 0 | 0 | pass (earlier) | `make pnr PNR_RUNS=rz_l2_walk_turn` |
| `rz_l2_rsp_port` | default, placeholder port budget | 4,380 | +324.6 ps | +77.7 ps | +675.8 ps | +11.4 ps | 0 | 0 | pass | `make pnr PNR_RUNS="rz_l2_rsp_port ..."` |
| `rz_l2_walk` | default, placeholder port budget | 6,178 | +816.5 ps | +77.6 ps | +893.5 ps | +11.1 ps | 0 | 0 | pass | the same |
| `rz_l2_wb_queue` | default, placeholder port budget | 16,309 | +906.3 ps | +82.6 ps | +1,328.0 ps | +15.4 ps | 0 | 0 | pass | `make pnr PNR_RUNS=rz_l2_wb_queue` |
| `rz_scope_detector_4x2x64` | 4 CUs, 2 banks, 64 entries, 2 sync slots | 19,044 | +627.9 ps | +56.6 ps | +823.8 ps | +14.7 ps | 0 | 0 | pass, on the slice before its table write moved to M | `make pnr PNR_RUNS=rz_scope_detector_4x2x64` |
| `rz_l2_tag_stage` | default, placeholder port budget, pins on four layers | 16,327 | +265.4 ps | +67.2 ps | +642.4 ps | +8.3 ps | 0 | 0 | pass | `make pnr PNR_RUNS=rz_l2_tag_stage` |
| `rz_l2_row_stage` | default, placeholder port budget, pins on four layers | 16,842 | +847.3 ps | +74.3 ps | +1,229.5 ps | +10.4 ps | 0 | 0 | pass, its router resumed under a 9 GB cap | `make pnr PNR_RUNS=rz_l2_row_stage` |
| `rz_l2_decide` | default, placeholder port budget | 9,260 | -337.2 ps | +57.0 ps | +320.8 ps | +53.4 ps | 0 | 0 | fail, an input-to-output path | `make pnr-rz_l2_decide` |
| `rz_l1_drain` | default | 252 | +778.0 ps | +72.5 ps | +876.9 ps | +11.5 ps | 0 | 0 | pass (earlier) | `make pnr PNR_RUNS=rz_l1_drain` |
| `rz_l1_sequencer` | default | 4,356 | +97.5 ps | +56.6 ps | +554.6 ps | +53.1 ps | 0 | 0 | pass (earlier), port delays from the clock port (no clock sink) | `make pnr PNR_RUNS=rz_l1_sequencer` |
| `rz_l1_fill` | default, no port buffers | 4,465 | +1,188.2 ps | +64.5 ps | +1,476.9 ps | +15.7 ps | 0 | 0 | pass | `make pnr PNR_RUNS="rz_l1_fill ..."` |
| `rz_l1_respond` | default | 9,517 | +326.1 ps | +81.1 ps | +628.3 ps | +22.6 ps | 0 | 0 | pass | `make pnr-rz_l1_respond` |

The decision part `rz_l2_decide` has no flop, and its worst path runs from
the request's address through the tag compare to the line state, 1,294 ps
from port to port against the 960 ps that the parts' placeholder rule
leaves. That path is in the bank's RTL. The crossbar CU row
`rz_xbar_rsp_cu`, the crossbar at 2x1 and `rz_mem_port` met timing after
CTS or global routing but were stopped at their memory cap (7 or 10 GB) in
detailed routing, whose memory grows with the routed wire. They now have a
14 GB cap under a lock. The bank's row stage stopped in the same way, and
its run was then taken on from global routing with the router under a 9 GB
cap, which it finished at 7.7 GB. The CU row's router, taken on in the same way under an 11 GB cap on the current RTL, went to 8.5 GB and had about 1,000 violations left in its third iteration when it was stopped for lack of time. The L1's
array, miss table and WCB met timing after global routing (+15.6, +38.7 and
+16.5 ps) and its front end missed by 4.6 ps there, and all four were
stopped at their memory cap in detailed routing. The L1's issue stage, at
2% utilization for its 16,732 port bits, was stopped in placement after
2.5 hours. The bank's request input, execute stage, response queue, tags,
MSHRs and data array have not been run, and neither has a whole
`make pnr`, so its time is not known. The detector slice ran on its RTL
from before its table write moved to M, and was not run again.

The netlist of the 2x1x64 build (723,323 cells, 27 RAM macros with the
project's own models in `dv/gls/rz_gls_rams.v`) leaves reset from X with
every control output known in Icarus (`make gls-reset`, 33 checks, pass)
and passes the top-level test `latency` against the reference model in
Verilator (`make gls-test`, 16 cycles for an L1 miss that hits in the L2,
as in the RTL), and `rand_small_s1` run by hand on the same binary also
passed. That netlist was synthesized from the RTL before the retiming of
the L1 and the bank and before the control block got its own reset, and
neither check has run on the current RTL. The
forced-X copy of the reset bench (`make gls-reset-x`), which shows that the
check fails on an X, was stopped for lack of memory in every try, so that
has not been shown on this netlist.

## Known issues

- The run of `bash .ci/run` in the results table used about 8,800 s of
  CPU, so a 2-core machine would need about 75 minutes (an estimate from
  the CPU time, not a run). Its build stage had up to 17.7 GB in use, and an
  earlier run up to 21.2 GB, where the 16x8 Verilation runs beside lint,
  elab and the unit builds, which leaves little room on a machine of 24 GiB.
- Timing at 400 MHz is met by `rz_ctrl`, `rz_mem_port`, `rz_l1` and the
  crossbar, with placement wires and port budgets. The
  L1 meets only after `repair_timing`: after `repair_design` it is at
  -233.1 ps on 494 endpoints (`make synth SYN_UNITS=rz_l1`), so a small
  change in the L1 can still move its result. `rz_l2_bank` misses by
  1,862.9 ps after `repair_design` on 14,993 endpoints inside the bank (the
  way written in M through D's row bypass, the tag compare and the decision
  to the tags' line state), with every port group inside its budget, so
  `make synth` fails. The bank's `repair_timing` was stopped before it
  finished. The bank was -2,306 ps before the last round of fixes and
  -1,902.4 ps before its detector slice wrote its table in M, and
  `doc/synthesis.rst` gives the paths left. Hold is not checked
  by `make synth`.
- The formal set `xbar` took 118 s in the CI run of the results table,
  but on a machine loaded with layout and test runs (load 15 to 40 on 8
  cores) it reached its time limit of 480 s twice before it passed, on the
  crossbar with its registered picks. Main's crossbar before that change
  took 431 s on the same machine, so the set sits near its limit under load.
- No test reaches a waiting atomic that closes an open WCB line of its own
  address while a reserved-lane write of that line is unacknowledged. The
  L1 test `atomic_behind_reserved` covers the atomic's own hazard, but a
  copy of the sequencer that drops the hazard of the line it closes still
  passes it.
- `make pnr` fails. Thirteen runs pass under the four-way criterion, and
  `rz_ctrl` is the only whole unit among them. No run over 20,000 cells has
  passed. The bank's decision part fails setup at WC by 337.2 ps on a path
  from its inputs through the tag compare to its line state, in a part with
  no flop, against the parts' placeholder port rule. The runs of the
  crossbar, the memory port and the L1's array, miss
  table, WCB and front end went over their memory caps in detailed routing
  (the front end also missed setup by 4.6 ps after global routing), the
  L1's issue stage did not finish placement, and six of the bank's parts
  have not been run (see Synthesis and layout). The glue of `rz_l1`,
  `rz_l2_bank` and `rz_scc` is not laid out by any run, because the parts
  have no port budget that could serve as their black-box views. The netlist checks passed
  on a netlist of the RTL before the L1 and the bank were retimed, and the
  forced-X run of the reset bench has not finished (see Synthesis and
  layout). The release waits for these.
- The specification states no bound on a refused CU's wait for an owed MSHR,
  so `promo_drain_normal_lane` (a releaser's line given up on the normal lane
  behind its own refused load and then snapshotted by a drain, with the
  bank's MSHRs full) checks only the watchdog. To make the case arise at
  4x2 as well as at 16x8, it now holds memory reads once the bank's MSHRs
  are full until the drain command, which lengthens its acquires (at most
  309 cycles for a given-up line at 16x8, 259 to 279 at 4x2).
- `promo_drain_mshr_full` runs at 4x2 with 400 cycles of memory latency.
  With one-entry crosspoints and the faster fill path, three streaming CUs
  kept at most 63 of the bank's 64 MSHRs busy at 200 cycles.
- With `xbar_depth` 1 the small builds lose streaming throughput, for which
  no target is set: `dr11_throughput` gives 44.2% and 59.0% (with stores) at
  4x2 and 22.2% and 31.1% at 2x1, where a CU's next head waits for the
  previous one's credit, which now takes a longer loop through the
  registered boundaries (56.8% and 28.5% before). They can be built with a
  deeper crossbar.
- The promoted acquire with 16 dirty lines in the flag's bank meets its
  limit of 112 cycles by 6 cycles at 16x8 (`promo_latency`, 106 cycles),
  and the promoted acquire fence by 5 (107 cycles). It
  needed the second reserved request slot per pair, because the registered
  boundaries lengthened the credit loop (design review finding B1).
- The cover point `l2_walk_retry_pending_c` (a walk visit that finds its
  way with an MSHR in D) is gone from the test plan, because the formal set
  `walk` proves, unbounded, that it cannot happen. That proof assumes that a
  replay which keeps its MSHR finds that MSHR's way pending, which the
  bank's `replay_hits_line_a` checks in simulation only for fills without
  error. The decision arm that puts such a visit back stays in the RTL and
  is excluded from coverage with the proof as its reason. The coverage run
  leaves out the 16x8 top level, and Verilator's line points in
  combinational blocks count every evaluation, so the line and branch
  figures may overstate.
- Four of the six formal sets are bounded (MSHR file to depth 13, tags and
  memory port to 12, detector to 18), because abc pdr did not converge on
  them in about ten minutes. The crossbar and walk sets are unbounded. The detector was proved unbounded before its
  evict mask and promotion buffer writes were reworked for timing, and not
  since. The MSHR harness does not drive the keep RAM or owed grants, the
  memory port's drains are not driven, and the detector's release bound is
  proved only without evictions of pending entries.
- The waiver of mutant M027 (reset value of `out_bank_q`, now the bank
  mask of the L1's output register) was checked again by reading the L1
  issue stage with its fence groups, and its test was run again, which the
  mutant survives. M003 was proved equivalent again on the crossbar with
  its send decode (`dv/mutants/equiv.sh`, 1,721 s), before the request
  side took bank masks (the mutant is in the response side), and M028 on
  the L1 with fence groups (132 s). M022 (bank decision) was proved before the bank was
  retimed (1,504 s) and not again since, and M015 and M033 were proved on
  modules whose logic has not changed since (`rz_ctrl` changed only in its
  assertions).
- The reference model's order search of mixed blocks has no bound below its
  step limit. It decided every block of `sys_mixed_words` at 4x2 with
  `+waves=8 +ops=80` for seeds 1 to 60, taking at most 140,062 steps in one
  search (seed 30). With twice the wavefronts (`+waves=16 +ops=60`, seeds 1
  to 10) it also decided every block, but one search took 715,828 of its
  1,000,000 steps (seed 1), so busier tests may end undecided. Both come from
  `make model-mixed-sweep`. Before the last change to the store orders, the
  search ran out of steps on seeds 1 and 9 with 16 wavefronts, and the
  undecided block of seed 1 was shown to have an order with an SMT solver
  (z3), run by hand and checked by replaying the order.
- `dr5_inval_promotion` passes, but it still passed with the detector cleared
  at the start or the end of a maintenance walk (tried on copies).
  `dr5_inval_detector` fails on a copy whose detector is reset while the
  banks take an invalidate-all (seven model violations at 2x1 and at 4x2)
  and passes on this design.
- The random runs with wg scope on shared words (`rand_wg_*`) also passed on
  the design from before the detector was wired. `wg_mp_random`, which gives
  every consumer stale payload in its L1, fails there (seeds 21 and 22, 87
  and 167 model violations at 2x1, 199 and 345 at 4x2) and passes on this
  design.
- `walk_starve` also passes on the bank from before the walk held its ways
  (the worst wait there was 846 cycles against the bound of 1,536).
  `walk_way_reuse`, with 700 to 900 cycle fills, waited 62,040 cycles on one
  way there and 898 cycles on this design.
- The detector's `full_row` unit test was run by hand against two planted
  faults on copies of the promotion buffer (a row one entry short, and the
  age order reversed), and failed on both. Neither is a row of the mutant
  table.
- Mutant M019 (the write-retire buffer's count loop one index past the end)
  passes every Verilator test, because Verilator reads the extra bit as zero.
  It is killed by `make test-retire`, test `count`, which runs in Icarus
  Verilog, where `count_o` becomes X. Icarus cannot parse the named
  assignment pattern of `RzDefaultCfg` or the buffer's concurrent assertions,
  so that testbench reads a copy of `rz_pkg` without `RzDefaultCfg` and is
  built with `SYNTHESIS` defined, and the assertions are checked only in the
  bank testbench under Verilator. Five earlier rows (M003, M006, M009, M011,
  M033) were proved with `dv/mutants/equiv.sh` rather than with eqy, which
  did not finish partitioning M003 in 20 minutes. M009's proof leaves the one
  signal the mutant changes unmatched.
- `dr11_throughput` at 16x8 gives 87.1%, and 86.5% with stores (85.2% in
  another run of the same RTL with the testbench before its reset
  changes), against 91.1% and 87.1% before fences left the L1 as one flit
  to several banks. Every CU empties its L1 with an acquire fence before
  each phase and then all stream from the same cycle, so the figure
  depends on where each CU's bank pick starts. The change was measured but
  its cause was not traced. The test prints its figures and does not fail
  below 85%, which only `l2_hit_random` checks, so its small margin is
  seen only in this table.
- The throughput figures count accepted requests at the CU ports. Requests
  held in the L1's miss entries and WCB can make them overstate the banks'
  own rate by a few percent.
- The control block resets two or three clock edges after `rst_ni` falls,
  so at power-up `PREADY`, `PRDATA` and `PSLVERR` are undefined until
  `clk_i` has made three rising edges with `rst_ni` low, and the APB master
  must keep `PSEL` low until then. The path from the control reset through
  the clear arcs of the response flops to the APB outputs is not timed,
  because the flow leaves OpenSTA's preset and clear arcs off
  (`sta_preset_clear_arcs_enabled`).
- After a mid-traffic reset the testbench checks the AXI response channels
  only for ready staying low through edge 3, because nothing can be
  outstanding at edge 4.
