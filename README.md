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
figures come from one CI run of this tree, except the bank unit's figures
from `make test-l2` and the 16x8 figures of `l2_hit_random`, `dr11_throughput`,
`promo_drain_mshr_full`, `promo_latency` and `make latency`, which come from
runs after the fill path change. The two model
figures come from runs of `make model`, which is not part of CI, the pipeline
model's from a run after its change for the fill path. The reference model's search figure comes from a run of
`make model-mixed-sweep`, which is not part of CI either.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| L1 miss that hits in the L2, no other traffic, 16x8 | at most 20 cycles | 13 cycles | `make latency` |
| L2 hits from all 16 CUs, each line drawn uniformly at random from a warmed footprint that fits in the L2, read only, 16x8 | at least 85% of 8 lines per cycle | 100.0% (8.00 per cycle) | `make test-top`, test `l2_hit_random` |
| same with 30% stores | at least 85% | 98.4% (7.87 per cycle), against 92.3% before aged and high-water WCB lines moved to the reserved lane | `make test-top`, test `l2_hit_random` |
| L2 read hits, each CU streaming its own lines, 16x8 | at least 85% | 95.3%, and 92.3% with 30% stores (87.0% before the reserved-lane change) | `make test-top`, test `dr11_throughput` |
| Promoted acquire, 16 dirty lines in the releaser's WCB, all in the flag's bank, 16x8 | at most 112 cycles (48 plus 4 per dirty line) | 79 cycles | `make test-top`, test `promo_latency` |
| same, spread over all eight banks, 16x8 | at most 112 cycles | 51 cycles | `make test-top`, test `promo_latency` |
| Promoted acquire with 0, 1 and 8 dirty lines, worst layout, 16x8 | at most 48, 52 and 80 cycles | 25, 36 and 57 cycles | `make test-top`, test `promo_latency` |
| Promoted acquire with 4 dirty lines in the flag's bank while 15 CUs stream load misses into it, 16x8 | bounded (the watchdog) | 32 to 50 cycles over four rounds, 50 to 64 reads outstanding (27 to 34 and 63 to 64 before fill beats left the bank pipeline) | `make test-top`, test `promo_drain_mshr_full` |
| Acquire that needs no promotion, against a relaxed atomic to the same bank, every bank, 16x8 | no more than the atomic | 14 against 14 cycles | `make test-top`, test `promo_acquire_latency` |
| Eight acquires at once from one CU, against eight relaxed atomics, 16x8 | reported only | 29 against 21 cycles | `make test-top`, test `promo_acquire_latency` |
| Atomics to one word from 16 CUs, one bank | one per cycle | 256 in 266 cycles | `make test-l2`, test `atomic_rate` |
| Read misses from 16 CUs into one bank, 200 cycles of memory latency | 0.25 lines per cycle (two banks per 256-bit port) | 0.277, and 0.280 with 30% stores | `make test-l2`, test `miss_stream` |
| Full-line load of a partially written line after an agent release, 2x1 and 4x2 | reported only | 249 to 250 cycles, one memory read and no memory write | `make test-top`, test `partial_line_read` |
| Walk's wait on one way under a miss stream that reuses it | at most 1,536 cycles | 121 cycles | `make test-l2`, test `walk_starve` |
| same, with fills of 700 to 900 cycles into every way of the set | at most 1,536 cycles | 898 cycles | `make test-l2`, test `walk_way_reuse` |
| System requests from 8 CUs to one line under a miss stream | at most 15 walks of other CUs ahead | 8 walks (1,488 cycles) | `make test-l2`, test `sys_starve` |
| Flush and invalidate-all under random traffic, 2x1 and 4x2 | reported only | up to 3,402 and 3,161 cycles | `make test-top`, test `maint_traffic` |
| Memory port with 200 cycles of latency, two banks | 0.5 lines per cycle | 0.500 reads, 0.500 writes | `make test-mem`, tests `bw_read`, `bw_write` |
| Crossbar, accepted flits per bank per cycle, 16x8 | one | 1.000 | `make test-xbar`, test `throughput` |
| Promotion protocol, message model | passes | 1,177,393 states | `make model` |
| Promotion protocol, pipeline model | passes | 81,559 states | `make model` |
| Reference model's order search of mixed blocks, `sys_mixed_words` seeds 1 to 10, 4x2 | every search decided within 1,000,000 steps | all decided, at most 24,041 steps (0.07 s) in one search with `+waves=8 +ops=80`, and 1,634 steps with `+check_memory=1` | `make model-mixed-sweep` |
| `bash .ci/run` on a clean clone, 8 cores | 10 minutes | 10 minutes (603 s) | `bash .ci/run` |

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
binary with lint and elab beside the builds, then runs `make test`,
`make mutants` and `make coverage` side by side. It prints the time, CPU time and peak memory of each
stage and ends with one `N passed, N failed` line. It needs Verilator 5.052, slang, Yosys with
`read_slang` and Icarus Verilog on the path. Icarus runs `make test-retire`, the
write-retire buffer's testbench, because a four-state simulator shows an X
that Verilator reads as zero.

## Synthesis

`make synth` synthesizes each unit on its own with Yosys and `read_slang`,
then buffers, sizes and times it with OpenROAD on ASAP7 at 400 MHz (2.5 ns),
at the slow corner (SS, 0.63 V, 100 C) with the RVT cells. Every unit is
built at the default configuration of 16 CUs and 8 banks. The flow, its wire
model and its limits are described in `doc/synthesis.rst`. In short, the
netlist is hierarchical, RAMs over 4,096 bits are black boxes with the
fakeram's timing, `repair_design` and `repair_timing -setup` run after a
rough initial placement, and the timing has no wire parasitics, so the
figures count pin loads only and will lose some slack to real wires.

The crossbar at 16x8 (about 1.8 million cells) is too large for OpenROAD in
the memory we have, so it is timed as one bank column (`rz_xbar_req_bank`)
and one CU row (`rz_xbar_rsp_cu`). The whole bank
(`rz_l2_bank`) ran out of memory in Yosys after about nine minutes on the
shared machine, so it is timed instance by instance (`rz_l2_bank.u_mshr` is
the MSHR file with the parameters it has in the bank). That leaves the logic
in `rz_l2_bank.sv` itself and the paths between the instances untimed.

| Unit | Cells | RAM black boxes | Area without RAMs (um2) | Slack before buffering | Worst setup slack | Total negative slack | Worst path |
|---|---|---|---|---|---|---|---|
| `rz_ctrl` | 3,984 | 0 | 421 | -247.7 ps | +1,078.7 ps | 0.0 ps | `apb_req_i[51]` to `event_count_q_$_DFF_PN0__Q_64` |
| `rz_mem_port` | 40,292 | 3 | 5,684 | -8,777.4 ps | +501.9 ps | 0.0 ps | `u_owt/valid_q_$_DFF_PN0__Q_3` to `u_owt/tag_q[27]_$_DFFE_PP__Q` |
| `rz_l1` | 208,320 | 2 | 28,307 | -118,507.4 ps | -1.1 ps | -1.1 ps | `u_miss/state_q_$_DFF_PN0__Q_33` to `u_array/g_tag[3].u_tag_ram/memory_q[8]_$_DFFE_PP__Q_23` |
| `rz_xbar_req_bank` | 166,909 | 0 | 24,725 | -30,451.5 ps | +801.4 ps | 0.0 ps | `u_arb_normal/priority_q_$_DFFE_PN1P__Q` to `offer_q_$_DFFE_PP__Q_387` |
| `rz_xbar_rsp_cu` | 69,478 | 0 | 10,247 | -14,758.0 ps | +1,214.1 ps | 0.0 ps | `g_bank[0].u_xpoint/u_normal/count_q_$_DFFE_PN0P__Q_1` to `rsp_q_$_DFFE_PP__Q_431` |
| `rz_l2_bank.u_tag_stage` | 14,594 | 0 | 1,754 | -23,012.0 ps | +1,270.9 ps | 0.0 ps | `t_req_q_$_DFFE_PP__Q_638` to `d_req_q_$_DFFE_PP__Q_307` |
| `rz_l2_bank.u_decide` | 7,172 | 0 | 669 | -2,797.7 ps | +707.1 ps | 0.0 ps | `req_i[623]` to `line_state_o[1]` |
| `rz_l2_bank.u_row_stage` | 15,120 | 0 | 2,035 | -13,667.9 ps | +1,555.1 ps | 0.0 ps | `dirty_write_i` to `m_dirty_row_q_$_DFFE_PP__Q_73` |
| `rz_l2_bank.u_exec_stage` | 24,219 | 0 | 2,722 | -10,696.4 ps | +9.7 ps | 0.0 ps | `a_req_q_$_DFFE_PP__Q_589` to `m_line_o[447]` |
| `rz_l2_bank.u_data` | 56,188 | 9 | 7,070 | -21,790.3 ps | +1,036.3 ps | 0.0 ps | `read_i` to `g_sub[2].g_half[1].u_ram` |
| `rz_l2_bank.u_mshr` | 57,147 | 1 | 7,842 | -24,271.8 ps | +9.3 ps | 0.0 ps | `u_ready_fifo/read_ptr_q_$_DFFE_PN0P__Q_2` to `u_ready_fifo/storage_q[10]_$_DFFE_PP__Q_2` |
| `rz_l2_bank.u_detector` | 88,534 | 0 | 12,075 | -41,728.9 ps | +48.4 ps | 0.0 ps | `d_copy_q_$_DFFE_PN0P__Q_97` to `u_promo/fresh_q_$_DFF_PN0__Q_798` |
| `rz_l2_bank.u_walk` | 5,817 | 0 | 671 | -4,600.3 ps | +1,758.3 ps | 0.0 ps | `state_q_$_DFFE_PN0P__Q_1` to `left_q_$_DFF_PN0__Q_2` |
| `rz_l2_bank.u_tags` | 53,198 | 8 | 5,914 | -31,359.9 ps | +1,433.3 ps | 0.0 ps | `update_set_i[2]` to `plru_q_$_DFFE_PN0P__Q_458` |
| `rz_l2_bank.u_rsp_queue` | 39,177 | 0 | 5,006 | -22,668.2 ps | +12.9 ps | 0.0 ps | `valid_q_$_DFF_PN0__Q_1` to `cu_count_o[43]` |
| `rz_l2_bank.u_wb_queue` | 12,983 | 0 | 1,786 | -4,881.7 ps | +1,830.7 ps | 0.0 ps | `tail_q_$_DFFE_PN0P__Q_1` to `data_q[0]_$_DFFE_PP__Q_360` |
| `rz_l2_bank.u_walk_turn` | 694 | 0 | 84 | +1,472.0 ps | +1,472.0 ps | 0.0 ps | `u_turn_arb/priority_q_$_DFFE_PN1P__Q` to `owed_q_$_DFF_PN0__Q_11` |

Every figure comes from `make synth` with the units named in the table
(`SYN_UNITS`), run one unit at a time while the machine was heavily loaded
(load average 20 to 30 on 8 cores). The two bank instances `u_tag_stage` and
`u_decide` first stopped at pin placement (too many ports for the die), and
their OpenROAD step was rerun by hand with the fixed script on the same
netlist. `rz_ctrl` and the two crossbar parts ran with an earlier state of
the script that placed pins two tracks apart, which does not change their
timing model. Every unit except `rz_l1` meets 2.5 ns with this wire model, several
with little room: the MSHR file has 9 ps, the exec stage 12 ps, the response
queue 13 ps and the detector 48 ps. Note that `repair_design` builds long
serial chains of slew buffers on high-fanout nets because all cells sit in
one cluster, so a placed run should do better on those nets and worse on
long wires.

Two paths were fixed in the RTL (see `doc/synthesis.rst`). The L1 issue
stage now registers only its pick and reads the flit in the next cycle, so
the WCB and miss-table muxes no longer sit behind the bank arbiter. After
`repair_design` the L1's worst slack went from -708.9 ps to -393.5 ps. Its
`make synth` run then went past the 20-minute limit in `repair_timing`
(synthesis alone took 795 s under the load), so the OpenROAD step was rerun
by hand on the same netlist, in 375 s. That run ends at -1.1 ps in the L1
tag RAM's flops (`u_miss/state_q` to `u_array/g_tag[3].u_tag_ram`), against
+0.4 ps before the fix, so `rz_l1` misses 2.5 ns by 1.1 ps with this wire
model after two fixes to its paths (the issue stage here and the buffering
and sizing of the flow). The outstanding-write table finds its lowest free slot
with a tree instead of a chain, which took `rz_mem_port` from 0.0 ps to
+501.9 ps.

## Known issues

- `promo_drain_normal_lane` is marked known. At 4x2 with seed 1 it met its
  case in 15 of 24 rounds (8 snapshot and 7 other-line rounds) but in no
  given-up round, which it requires, and it found no data or model error.
  At 16x8 it passes (22 of 24 rounds, 9 of them with the load still
  refused at the drain).
  The test was written on a tree whose bank still took fill beats in its
  pipeline. The likely reason is that the bank's MSHRs now turn over
  faster, so the releaser's load is no longer refused when its line would be
  given up, but that has not been checked.
- The L2 bank's MSHR file has not been through `make synth` since its
  replay FIFO became a ready set with a registered pick, so its row in the
  synthesis notes (+9.3 ps) is for the FIFO. A run of `syn/synth.sh` on the
  MSHR file alone, on a copy with every port budgeted flop to flop, gave
  +240.6 ps on its worst flop-to-flop path. Its port paths are only timed
  inside the bank.
- `bash .ci/run` misses its aim of ten minutes on 8 cores by a few seconds.
  The last run on a clean clone of this tree took 603 s: builds, lint and
  elab side by side 367 s, then tests (236 s) and mutants (219 s) side by
  side. The run before it, on the same RTL and tests, took 660 s. Elab is the
  long pole, with Yosys flattening and checking the 16x8 design on one core
  for about 370 s, just ahead of the 16x8 top-level build (360 s). The run
  used about 4,500 s of CPU, so a 2-core machine needs at least 37 minutes.
  That is an estimate from the CPU time, not a run.
- A WCB line whose own line still has a normal-lane request out is given up
  on the normal lane, so a drain that snapshots it can still wait behind the
  CU's loads to a bank whose MSHRs are full. No directed test covers this
  case. Aged and high-water lines without such a request now take the
  reserved lane, which brought `promo_drain_mshr_full` at 16x8 from 56, 833,
  1,211 and 839 cycles down to 27 to 34 (see the microarchitecture notes).
- Under the fifteen load streams of `promo_drain_mshr_full`, bank 0's tag
  stage is nearly always busy. Over the 817 cycles of the slow second round
  before the change to the reserved lane, it took 266 fill beats, 133
  replays and 390 crossbar heads, 234 of which were refused for want of an
  MSHR, and the bank finished only about 0.16 lines per cycle. Fill beats no
  longer take tag-stage slots, and this round has not been measured again. In the three slow rounds its outstanding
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
  testbench notes). The detector's `full_row` unit test was run by hand
  against two planted faults on copies of the promotion buffer (a row one
  entry short, and the age order reversed), and failed on both. Neither is a
  row of the mutant table.
- Mutant M019 (the write-retire buffer's count loop one index past the end)
  passes every Verilator test, because Verilator reads the extra bit as zero.
  It is killed by `make test-retire`, test `count`, which runs in Icarus
  Verilog, where `count_o` becomes X. Icarus cannot parse the named
  assignment pattern of `RzDefaultCfg` or the buffer's concurrent assertions,
  so that testbench reads a copy of `rz_pkg` without `RzDefaultCfg` and is
  built with `SYNTHESIS` defined, and the assertions are checked only in the
  bank testbench under Verilator. M022 and M028 survive their tests and are
  proved equivalent with `dv/mutants/equiv.sh`, leaving the nets the mutant
  changes on purpose unmatched. Both proofs were run again on this tree
  (912 s and 214 s). Five earlier rows (M003, M006, M009, M011, M033) were
  proved with the same script rather than with eqy, which did not finish
  partitioning M003 in 20 minutes. M009's proof leaves the one signal the
  mutant changes unmatched.
- The synthesis figures have no wire parasitics and time the crossbar and
  the L2 bank in parts (see Synthesis). The whole `rz_l2_bank` does not fit
  in Yosys in the memory we have, the bank's own glue logic is not timed,
  and `rz_l1` misses 2.5 ns by 1.1 ps (`u_miss/state_q` to the L1 tag RAM's
  flops). Formal runs are not set up yet.
- `make coverage` fails on one cover point, `l2_walk_retry_pending_c` (a walk
  visit that finds its way with an MSHR in D), which no test reaches. The
  coverage run leaves out the 16x8 top level. See `dv/cov/README.rst`.
- The throughput figures count accepted requests at the CU ports. Requests
  held in the L1's miss entries and WCB can make them overstate the banks'
  own rate by a few percent. With 2 CUs and 1 bank the crossbar offers a bank
  only 0.4 flits per cycle, because a CU's next head waits for the previous
  one's commit.
- After a mid-traffic reset the testbench checks the AXI response channels
  only for ready staying low through edge 3, because nothing can be
  outstanding at edge 4.
