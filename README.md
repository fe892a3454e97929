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
  system-scope atomics.
- Crossbar: per-pair crosspoint buffers with credits on both networks, a
  reserved lane for drain traffic, round-robin arbitration, two cycles each
  way.
- L2 bank: 64 KiB, 16-way, write-back, write-allocate without fetch, byte
  dirty masks with partial lines, four data sub-banks with a write-retire
  buffer, 64 MSHRs with ordered target lists, writes acknowledged on joining a
  list, retry at the crosspoint head with owed MSHRs handed out round-robin,
  reads of a partial line that merge the fill under the dirty bytes, and an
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
  command (flush, invalidate-all) that runs beside traffic, and wrapping
  event counters for promotions, drain commands and evictions of detector
  entries with pending CUs. `sw/rz_scc_regs.h` is the C register header.
- Scope-mismatch detector, one slice per bank, looked up in the tag stage
  beside the L2 tags: per-half pending, writer and seen masks, eviction wait,
  fresh drains, drain commands and drain-done on the reserved lanes, and a
  promotion buffer that releases parked acquires oldest first. The L1
  flash-invalidates before it delivers a flagged response.
- Verification: a C reference model over DPI that checks the three rules of
  the memory model, a SystemVerilog top-level testbench with an AXI memory
  model of 200 cycles latency, unit testbenches, rumur models of the promotion
  protocol, and a mutant table.

## Measured results

Each figure names the make target and test that printed it. The simulation
figures come from one CI run of this tree. The two model figures come from an
earlier run of `make model`, which is not part of CI and whose models have
not changed since. The reference model's search figure comes from a run of
`make model-mixed-sweep`, which is not part of CI either.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L1 miss that hits in the L2, no other traffic, 16x8 | at most 20 cycles | 13 cycles | `make latency` |
| L2 hits from all 16 CUs, each line drawn uniformly at random from a warmed footprint that fits in the L2, read only, 16x8 | at least 85% of 8 lines per cycle | 99.5% (7.96 per cycle) | `make test-top`, test `l2_hit_random` |
| same with 30% stores | at least 85% | 98.8% (7.90 per cycle), run on its own after aged and high-water lines moved to the reserved lane (92.3% before) | `make test-top`, test `l2_hit_random` |
| L2 read hits, each CU streaming its own lines, 16x8 | at least 85% | 93.3%, and 92.1% with 30% stores, run on its own after aged and high-water lines moved to the reserved lane (87.0% before) | `make test-top`, test `dr11_throughput` |
| Promoted acquire, 16 dirty lines in the releaser's WCB, all in the flag's bank, 16x8 | at most 112 cycles (48 plus 4 per dirty line) | 79 cycles | `make test-top`, test `promo_latency` |
| same, spread over all eight banks, 16x8 | at most 112 cycles | 51 cycles | `make test-top`, test `promo_latency` |
| Promoted acquire with 0, 1 and 8 dirty lines, worst layout, 16x8 | at most 48, 52 and 80 cycles | 25, 36 and 57 cycles | `make test-top`, test `promo_latency` |
| Promoted acquire with 4 dirty lines in the flag's bank while 15 CUs stream load misses into it, 16x8 | bounded (the watchdog) | 27 to 34 cycles over four rounds, 63 to 64 reads outstanding (run on its own, not in the CI run) | `make test-top`, test `promo_drain_mshr_full` |
| Acquire that needs no promotion, against a relaxed atomic to the same bank, every bank, 16x8 | no more than the atomic | 14 against 14 cycles | `make test-top`, test `promo_acquire_latency` |
| Eight acquires at once from one CU, against eight relaxed atomics, 16x8 | reported only | 29 against 21 cycles | `make test-top`, test `promo_acquire_latency` |
| Atomics to one word from 16 CUs, one bank | one per cycle | 256 in 266 cycles | `make test-l2`, test `atomic_rate` |
| Full-line load of a partially written line after an agent release, 2x1 and 4x2 | reported only | 228 to 250 cycles, one memory read and no memory write | `make test-top`, test `partial_line_read` |
| Walk's wait on one way under a miss stream that reuses it | at most 1,536 cycles | 124 cycles | `make test-l2`, test `walk_starve` |
| System requests from 8 CUs to one line under a miss stream | at most 15 walks of other CUs ahead | 8 walks (1,536 cycles) | `make test-l2`, test `sys_starve` |
| Flush and invalidate-all under random traffic, 2x1 and 4x2 | reported only | up to 2,980 and 3,218 cycles | `make test-top`, test `maint_traffic` |
| Memory port with 200 cycles of latency, two banks | 0.5 lines per cycle | 0.500 reads, 0.500 writes | `make test-mem`, tests `bw_read`, `bw_write` |
| Crossbar, accepted flits per bank per cycle, 16x8 | one | 1.000 | `make test-xbar`, test `throughput` |
| Promotion protocol, message model | passes | 1,177,393 states | `make model` |
| Promotion protocol, pipeline model | passes | 88,735 states | `make model` |
| Reference model's order search of mixed blocks, `sys_mixed_words` seeds 1 to 10, 4x2 | every search decided within 1,000,000 steps | all decided, at most 24,041 steps (0.07 s) in one search with `+waves=8 +ops=80`, and 1,634 steps with `+check_memory=1` | `make model-mixed-sweep` |
| `bash .ci/run` on a clean clone, 8 cores | 10 minutes | 15 minutes (897 s) | `bash .ci/run` |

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
make model     # rumur models of the promotion protocol (not part of CI)
make synth     # Yosys and OpenSTA on ASAP7 at 400 MHz, unit by unit (not part of CI)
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
binary with lint and elab beside the builds, then runs `make test` and
`make mutants` side by side. It prints the time, CPU time and peak memory of each
stage and ends with one `N passed, N failed` line. It needs Verilator 5.052, slang and Yosys with
`read_slang` on the path.

## Synthesis

`make synth` synthesizes each unit on its own, because the whole design is
too large to take in one piece: `rz_l1`, `rz_xbar`, `rz_l2_bank`,
`rz_mem_port` and `rz_ctrl`, all at the default configuration of 16 CUs and
8 banks. Yosys reads the RTL with `read_slang`, flattens the unit, maps the
flip-flops with `dfflibmap` and the logic with `abc -D 2500`, using the ASAP7
RVT libraries of the platform's slow corner (SS, 0.63 V, 100 C). OpenSTA then
times the netlist with a 2.5 ns clock. Every unit has 20 minutes
(`SYN_TIMEOUT`), and a unit that runs past that is reported as not finished.
`syn/report.sh` prints the table below.

A RAM wrapper that holds more than 4,096 bits becomes a black box. Its cell
gets the timing of the platform's fakeram macros (218 ps clock to output, 50
ps setup and hold) from a liberty file that `syn/synth.sh` writes, and no
area. Smaller wrappers are synthesized as flip-flops. Ports have no external
delay, and nothing is placed or buffered, so high-fanout nets look slower
than they will after placement and repair. Note that the slack of a unit can
move by a few hundred picoseconds between ABC runs.

| Unit | Cells | RAM black boxes | Area without RAMs (um2) | Worst setup slack | Worst path |
|---|---|---|---|---|---|
| `rz_ctrl` | 1,335 | 0 | 156.3 | +438.3 ps | `bank_err_valid_i[6]` to `capture_addr_q` |
| `rz_mem_port` | 29,492 | 3 | 4,564.3 | -6,585.3 ps | `u_wbq.u_arb.priority_q` to `u_owt.tag_q` |
| `rz_xbar` | 1,823,299 | 0 | 297,045.8 | -9,621.2 ps | `cu_req_bank_i[47]` to `u_req_net.g_bank[2].u_bank.g_cu[0].u_normal.storage_q[1]` |
| `rz_l1` | 154,506 | 2 | 24,019.6 | -18,820.4 ps | `u_front.s1_valid_q` to `u_issue.g_queue[0].u_normal.storage_q[0]` |
| `rz_l2_bank` | not finished in 35 minutes | 17 | | | |

In `rz_mem_port`, 6,399 endpoints fail, with a total negative slack of -31.4 us.
The worst paths are only six gates deep, but single gates take 2 to 4.5 ns
because they drive hundreds of loads without buffers, so these paths need
buffering before they say much about the RTL. The worst endpoint groups are
`u_owt.tag_q`, `u_wbq.line_q`, the write data of the outstanding-write table's
RAM, `u_owt.next_q` and the table's head, tail and drain counters, all between
-4.7 and -6.6 ns.

In `rz_xbar`, the total negative slack is -2,075 us. The run listed only its
first 1,000 failing endpoints, all in the normal-lane crosspoint storage
(`u_req_net.g_bank[*].u_bank.g_cu[*].u_normal.storage_q`), which ends paths
from the CU request ports.

In `rz_l1`, the worst path starts at the first pipeline stage's valid flop,
which drives the issue queues of all eight banks without a buffer. Like the
other units, it needs buffering before its figure says much about the RTL.

These runs were made with `make synth` while the machine was shared and
heavily loaded (load average 10 to 40 on 8 cores). `rz_l1` finished in 196 s
on its second try. `rz_l2_bank` ran past a 35-minute limit
(`SYN_TIMEOUT=2100`) in ABC on its second try. `rz_mem_port` and `rz_xbar` ran past 20
minutes on the first try and finished on the second (1,183 s and 1,170 s).

## Known issues

- `bash .ci/run` misses its aim of ten minutes on 8 cores: the last run on a
  clean clone took 897 s (builds, lint and elab side by side 519 s, tests
  84 s, mutants 294 s). The 16x8 top-level build is the long pole: its
  Verilation runs on one core for about five minutes before the C++ compile.
  The run used about 5,600 s of CPU, so a 2-core machine needs at least 47
  minutes. That is an estimate from the CPU time, not a run.
- A WCB line whose own line still has a normal-lane request out is given up
  on the normal lane, so a drain that snapshots it can still wait behind the
  CU's loads to a bank whose MSHRs are full. No directed test covers this
  case. Aged and high-water lines without such a request now take the
  reserved lane, which brought `promo_drain_mshr_full` at 16x8 from 56, 833,
  1,211 and 839 cycles down to 27 to 34 (see the microarchitecture notes).
- Under the fifteen load streams of `promo_drain_mshr_full`, bank 0's tag
  stage is nearly always busy. Over the 817 cycles of the slow second round
  before the change, it took 266 fill beats, 133 replays and 390 crossbar
  heads, 234 of which were refused for want of an MSHR, and the bank finished
  only about 0.16 lines per cycle. In the three slow rounds its outstanding
  reads fell to between 0 and 5 while the acquire waited. Whether they also
  dip outside a long promotion has not been measured.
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
  way there and 861 cycles on this design.
- The event counters are checked at the top level by `evt_counters` with
  counts that follow from the detector rules. No test reaches a 32-bit wrap,
  because the counters cannot be preset and a wrap takes 2^32 events (see the
  testbench notes). The detector's `full_row` unit test has not been run
  against a planted fault.
- Mutants M019, M020, M022 and M028 survive their tests. M020 (the write-retire
  buffer's forward of a pushed line) was killed by `smoke` before the fill
  merge and survives it since, so it needs a new test. Five rows (M003, M006,
  M009, M011, M033) were proved equivalent with Yosys's `equiv_make`,
  `equiv_simple` and `equiv_induct` through `dv/mutants/equiv.sh` rather than
  with eqy, which did not finish partitioning M003 in 20 minutes. M009's
  proof leaves the one signal the mutant changes unmatched.
- `rz_l2_bank` has not been synthesized to the end, and `rz_l1`,
  `rz_mem_port` and `rz_xbar` fail 2.5 ns before any buffering (see
  Synthesis). No failing path has been fixed yet. Coverage and formal runs
  are not set up yet.
- The throughput figures count accepted requests at the CU ports. Requests
  held in the L1's miss entries and WCB can make them overstate the banks'
  own rate by a few percent. With 2 CUs and 1 bank the crossbar offers a bank
  only 0.4 flits per cycle, because a CU's next head waits for the previous
  one's commit.
- After a mid-traffic reset the testbench checks the AXI response channels
  only for ready staying low through edge 3, because nothing can be
  outstanding at edge 4.
