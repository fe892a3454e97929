# L2 bank fill path: measurements and proposed change

Each AXI port serves two banks, so to keep a 256-bit port full with 200
cycles of memory latency a bank must finish 0.25 lines per cycle with about
50 lines in flight. Today a missed line costs four slots of the bank's
one-per-cycle pipeline: its crossbar head, two fill beats (a fill beat takes
the D slot) and the replay of its first target. That puts the ceiling at
exactly 0.25 lines per cycle with no slot lost, and slots are lost. We
propose to write fill beats into a per-MSHR fill-line RAM outside the
pipeline and to install the line in the same slot that replays its first
target, answering that target from the fill. A missed line then costs two
slots, and a scratch copy that models the slot use reaches 0.28 lines per
cycle.

## Measurements

The bank testbench has a new test, `miss_stream` (`make test-l2`, or
`build/l2/Vtb_rz_l2_bank +test=miss_stream`). All 16 CUs keep four read
misses queued at the bank, to lines that are never reused, so the footprint
has no bound. The memory model answers every read after exactly 200 cycles
and sends at most one beat per cycle. After 1,500 cycles of warm-up we
measure 8,000 cycles. The second phase sends 30% stores, each to the line
that the CU read eight reads earlier, so most stores hit and dirty a line and
its later eviction makes a write-back. Every response is checked against the
testbench's golden image, as in the other bank tests.

The test checks that its slot counts add up to the window, that the mean
MSHRs in flight agree with rate times lifetime within 15%, and that no MSHR
lives longer than the interface specification's bound on a walk's wait for
one way (1,536 cycles). It prints the rate against 0.25 but does not fail on
it, because the top-level `miss_stream` test holds that target.

Seed 1, 16 CUs:

| Figure | Reads only | 30% stores |
|---|---|---|
| Lines finished per cycle | 0.181 | 0.190 |
| MSHRs in flight, mean | 55.0 | 50.4 |
| MSHR lifetime, allocation to free | 299.5 | 263.5 |
| of which allocation to read accepted | 1.0 | 1.0 |
| of which read to first fill beat in D | 206.0 | 205.8 |
| of which first to last fill beat | 3.4 | 2.4 |
| of which last fill beat to free (replays) | 89.1 | 54.3 |
| MSHRs queued for replay, mean | 15.3 | 9.0 |
| MSHRs free but held for owed CUs, mean | 5.7 | 4.1 |
| Write-backs | 0 | 263 |

Where the 8,000 D-stage slots went:

| Slot | Reads only | 30% stores |
|---|---|---|
| Head that allocated an MSHR | 1,452 (18.2%) | 1,551 (19.4%) |
| Head that hit or joined | 0 | 640 (8.0%) |
| Head refused for want of an MSHR | 1,929 (24.1%) | 893 (11.2%) |
| Head retried for another reason | 0 | 0 |
| Fill beat | 2,958 (37.0%) | 3,038 (38.0%) |
| Replay of a first target | 1,450 (18.1%) | 1,519 (19.0%) |
| Replay of a joined target | 0 | 0 |
| Walk | 0 | 0 |
| Empty, T held by a hazard | 211 (2.6%) | 359 (4.5%) |
| Empty, nothing in T | 0 | 0 |

Seed 2 gives 0.179 and 0.196 lines per cycle with lifetimes of 294.6 and
257.9 cycles. With 8 or 4 streaming CUs (`+stream_cus=8`, `+stream_cus=4`)
the read rate stays at 0.183 and 0.185, so the number of streams is not the limit.

## Where the time goes

The pipeline is never empty. Every slot goes to line work or to a refused
head, and the line work alone costs four slots per line. With a quarter of
the slots refused and 3% held, (1 - 0.267) / 4 = 0.183 lines per cycle,
which is what we measure.

MSHRs are held about 90 cycles past their fill. That wait is not spent on set
conflicts (only 2.6% of slots are hazard holds). It is the queue of filled
MSHRs waiting for T. A waiting replay found T busy in 2,887 of the 8,000
cycles, and fill beats held T in 2,958. The replay engine also leaves a gap
after each single-target MSHR, because the ready FIFO pops one cycle after
the last issue, and in those gaps T takes a crossbar head (1,085 cycles had
MSHRs queued and no replay on offer). With the MSHRs full, that head is
refused. So the loop closes: MSHRs wait for slots, and the
slots go to heads that are refused because the MSHRs are waiting.

The 400-cycle lifetime seen at the top level under `promo_drain_mshr_full`
has the same shape. There the README counts 266 fill beats, 133 replays and
390 heads (234 refused) in 817 cycles, so the tag stage was nearly full, a
third of its slots went to fill beats and 29% to refused heads.

Four experiments on scratch copies of the RTL (not on this branch) check
the slot model. The last three drop fill data, so their data checks fail, and
only their rates count.

| Copy | Reads only | 30% stores | What it shows |
|---|---|---|---|
| Replay FIFO pops with the last issue, so replays go back to back | 0.164, lifetime 333 | 0.164 | Worse. With the gaps gone, replays lock heads out until the queue drains, and the misses then leave and return in bursts of 64. A read now takes 227 cycles to its first beat instead of 206, which fits bursts of 128 beats delivered one per cycle. |
| First fill beat does not take the D slot | 0.223, lifetime 226 | 0.213 | Three slots per line give +23%. The replay wait falls from 89 to 10 cycles. Refusals still take 29.5% of the slots, and 4.4 free MSHRs on average wait for owed CUs. |
| No fill beat takes the D slot, the MSHR sees the beats directly, and the first replay sets the line `CLEAN` (assertions off) | 0.283, lifetime 211, 59.8 in flight | 0.281, lifetime 210 | Two slots per line. Seed 2 gives 0.281 and 0.282. Refusals now take 38% of the slots and hazard holds 5% to 7%, but those slots are spare. 3.1 free MSHRs on average wait for owed CUs. |
| The third copy with the replay FIFO of the first, so replays go back to back | 0.282, lifetime 211 | 0.283, lifetime 210 | No convoys once slots are spare. Seed 2 gives 0.283 in both phases. |

## Candidate fixes

| Candidate | Slots per line | Estimated rate | Notes |
|---|---|---|---|
| None (today) | 4 | 0.181 measured | Ceiling 0.25 with no slot lost |
| Fill beats written outside the pipeline, one install slot per line | 3 | 0.223 measured on the second copy above | Ceiling 0.333, still below the target with the refusals we see |
| The above, with the install in the slot of the first target's replay, answered from the fill | 2 | 0.28 measured on the third copy above | Ceiling 0.5, so the slots stop being the limit and the MSHRs become it. A lifetime of 211 cycles with about 3 entries held for owed CUs gives (64 - 3) / 211 = 0.29, close to what the copy shows. |
| Refused heads kept out of T | 4 | 0.25 at most | Its slots only matter while slots are short. The bank cannot turn a head away before it sees it, because the crossbar's ready must not depend on its valid, so this needs an interface change. The back-to-back replay copy shows that starving heads makes convoys. |
| MSHRs freed sooner when their replays wait on set conflicts | 4 | +3 to +4% at most | Hazard holds are 2.6% to 4.5% of the slots. The long wait after the fill is queueing for T, not conflicts. |

We propose the third row. It needs the second, and the other two are not
worth an interface change or the risk once slots are no longer short.

We also considered answering the first target straight from the beat path
without entering T at all, for one slot per line. That needs a fourth push
port on the response queue and a second write port on the line state with
its own bypass into T, and the MSHRs would still cap the rate near 0.30, so
it buys little.

## Proposed change

### Fill-line RAM

A new RAM holds the line of each MSHR while it fills, as two `rz_ram_1r1w`
of 64 x 256 bits, one per half, placed in `rz_l2_data` beside the saved-line
RAM. A fill beat follows the path it has today up to the merge: it is
registered in the tag stage, the saved line and keep mask are read the cycle
after it arrives, and the merged beat is formed the cycle after that. Instead
of taking the D slot and writing the data array, the merged beat is written
into its half of the fill-line RAM at the MSHR's index. Each half RAM takes
at most one write per cycle because the port sends at most one beat per
cycle, so fills never wait and never hold T.

The MSHR's `err_q` and `filled_q` are updated by the beat write instead of by
D. The last beat marks the MSHR ready for replay.

| RAM | Words x bits | Written by | Read by |
|---|---|---|---|
| fill line, half 0 and half 1 | 64 x 256 each | every fill beat, merged with the saved bytes | the install, in T |
| saved line (unchanged) | 64 x 512 | M of a merging allocation | the cycle after each beat arrives |

The price is 32 Kbit per bank, the same as the saved-line RAM. We could fold
the two RAMs into one by merging each beat in place, but then a save and a
beat can want the one write port in the same cycle, and neither can wait.

### Install with the first target

The replay of target 0 of a filled MSHR whose fill did not fail carries an
install flag. It enters T like any replay, with the same priority (replays,
then walk visits, then crossbar heads). The fill-line RAM is read in the
cycle it leaves T, so a replay held in T reads it only once. In D it:

- writes both halves of its sub-bank with the fill line, with no array read,
- writes the line state as `CLEAN`, or `DIRTY` for a merged line, with the
  way still pending until the last target frees the MSHR,
- if the retire buffer holds the way, replaces that entry with the fill line,
- and carries the fill line to M and A as the line it read, so a read is
  answered from it and an atomic operates on it. The data array already
  registers a forwarded retire-buffer line for M (`forward_line_q`), and the
  install loads the fill line there the same way.

The fill line already holds the dirty bytes of a partial line, because each
beat was merged with the saved line. Nothing can write the way between the
allocation and the install, since every access to the line joins the target
list, so replacing a retire-buffer entry with the fill line is exact. Without
that replacement, the entry would later retire over the installed line.

Target 0 is the access that allocated, so it is a line read or an atomic
(a system-scope atomic's refetch included). Joined targets replay after it
in order, as today, and read the installed line from the array or from A and
W through the existing forwarding. A read behind a same-set writer still
waits one cycle in T.

A replay that installs takes the state of the line as the fill leaves it.
The decide logic must treat the way as `CLEAN` (or `DIRTY` when merged) for
the first target's own dirty update, and the assertion that a replay finds a
full line (`replay_hits_line_a`) must exempt the install.

### Ready set instead of the ready FIFO

Today the fill's push into the ready FIFO and a join's re-push both come from
D, so there is one push per cycle. With fills outside the pipeline, a last
beat and a join into a filled MSHR can land in the same cycle. We replace the
FIFO with a ready bit per MSHR and an `rz_rr_arb` of 64. The picked MSHR
issues all of its waiting targets, as the FIFO head does now. Replays of
different lines lose the fill order, which nothing relies on. An MSHR still
waits behind at most 63 others with four targets each, so the walk's bound is
unchanged.

The ready set has no gap between MSHRs, so replays can run back to back. The
first experiment above showed that this makes convoys while slots are short,
but the fourth showed none with two slots per line. `miss_stream` would show
a convoy as memory time per read above 206 cycles.

### Interactions

- **Same-line order.** Target 0 is installed and answered first, then the
  joined targets replay in list order. A request that reaches D after the
  install still hits the MSHR in the CAM and joins, as today.
- **Partial-line merge.** The saved line and keep mask are read at the same
  time as today, and only the destination of the merged beat changes. The
  assertions `saved_before_fill_a` and `keep_written_a` carry over to the
  fill-line write.
- **Walk hold and bounded wait.** The way stays pending from allocation to
  the last replay, so the walk still skips it and comes back. Its wait gets
  shorter, because a fill no longer needs slots to land. Held ways still
  refuse new MSHRs.
- **Fill errors.** A beat with an error sets `err_q` at its write. A failed
  MSHR gets no install flag, so target 0 replays as today (reads and atomics
  get the error, writes are performed on the line, which stays partial or
  invalid), and the array is not written.
- **Reset in mid-fill.** The beat register, the MSHRs and the ready set are
  reset, and the memory port is reset with the bank. The fill-line RAM holds
  only data. An entry is read only after its last beat since the allocation,
  and beats of one read arrive in order, so a stale entry is never installed.
- **Full queues.** An install that finds the response queue short waits in T
  like any replay. An atomic as target 0 counts against the retire buffer
  like any writer. The install evicts nothing, because the victim left at the
  allocation.
- **Retire buffer.** Fill beats no longer update buffered copies. The install
  replaces the entry of its way, both halves at once, and the retire buffer's
  per-beat keep logic goes away.
- **Detector.** The install is a replay, so the detector reads its set in T
  for target 0 exactly as it does for today's first replay. Fill beats no
  longer hold T, which also stops them from freezing the detector's T stage.

## Murphi pipeline model

`rz_promotion_pipe.m` models the fill as a pipeline access (`SRC_FILL`,
`K_FILL`) that wins arbitration over replays and lanes and completes the line
at its write-back, followed by replays. It must change with the RTL:

- "memory returns fill" sets `filled` directly, and the `SRC_FILL` pick and
  `K_FILL` kind go away,
- the replay of target 0 completes the line (memory data under the non-dirty
  bytes) and then performs its own access on it,
- the same-line stall treats that replay as a writer of the line.

The model has one MSHR, so the ready set and its order are not modelled. It
must be run again (`make model`) and its state count and time recorded.

## Tests

| Test | What it must show |
|---|---|
| `miss_stream` (bank) | at least 0.25 lines per cycle in both phases, lifetime near 211 cycles, no fill-beat slots. Once the change lands, a rate below 0.25 fails the test. Its lifetime split reads fill beats in D today, so it must follow them to the fill-line RAM. |
| `miss_stream` (top level) | the port target with two banks per port |
| `merge_read`, `merge_join`, `merge_many`, `merge_retire` | partial lines merged through the fill-line RAM, and the retire entry replaced by the install |
| `merge_error`, `random_errors` | errors on the first beat, the last beat and both, with a read, an atomic and joined writes behind |
| new: reset between the two beats of a fill | no stale install, and an access to the same line in the first cycle after reset |
| new: installs held for response room | a miss stream with few crossbar credits; no response lost or repeated |
| new: last beat and join in one cycle | both MSHRs replay, in list order within each |
| `walk_dr17`, `walk_starve`, `walk_way_reuse`, `sys_atomic`, `sys_starve` | walk waits and system-atomic refetches through the install |
| `plru_reuse` | the install's touch of the PLRU tree |
| `mshr_idle`, `mshr_owed`, `mshr_full`, `retire_forward`, `latency`, `throughput` | unchanged results |
| `promo_drain_mshr_full`, `partial_line_read` (top level) | promotion under full MSHRs and the full-line load |
| `make model` | the changed pipeline model |

Mutant rows whose lines go away with the fill path (the D-stage fill and the
retire buffer's per-beat update) leave the table as the rules allow, and new
rows may be drawn on the new lines.
