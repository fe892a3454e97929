# Review of the L2 bank fill path change

We reviewed the fill path change in `bank_fill_proposal.md` against the
interface specification, the L2 bank sections of the microarchitecture notes,
the earlier findings DR3, DR10, DR15, DR16 and DR17, and the bank RTL as it
stands. Every case below was worked cycle by cycle on the proposed design.
Nothing was simulated. One timing run was made on a scratch copy of the MSHR
file, described under R1. The scratch copy is not part of the project.

| ID | Failing case | Severity | Fix | Test that must cover it |
|---|---|---|---|---|
| R1 | We built the proposed ready set on a scratch copy of `rz_l2_mshr` (a ready bit per MSHR, `rz_rr_arb` of 64, the pick popping with its last issue so that replays run back to back, and a join setting the bit over a pop) and ran `syn/synth.sh rz_l2_bank.u_mshr` on it. The MSHR file misses 2.5 ns by 508.7 ps after `repair_timing` (total negative slack 138 ns), against +9.3 ps for today's FIFO in the same flow on the same machine. The worst path runs from the arbiter's pointer through the two 64-bit carry chains of `rz_rr_arb` (`priority_q - 1` and `~masked_req + 1`, a grant after about 2.0 ns), then through the `next_q` and `count_q` muxes to the last-issue compare and back into the pointer. The proposal did not time this path. We did not run a variant with the gap or with a registered pick. | high | Register the pick. Choose the next ready MSHR one cycle ahead into a head register, as the FIFO's head is a register today, and let that head issue its targets. A find-first tree of six levels instead of the two carry chains would also shorten the pick. Keeping the one-cycle gap of R2 takes the pop out of the same cycle as the issue. | `make synth` with the MSHR file at zero or positive slack, and the MSHR tests (`mshr_full`, `mshr_owed`, `mshr_idle`) with several MSHRs made ready in one cycle. |
| R2 | 64 MSHRs hold four targets each (hot lines with joins), and memory returns the 64 lines back to back, one beat per cycle. Lines become ready one every two cycles and each needs four replay slots, so with the gapless ready set T takes a replay in every cycle from the first install until all 256 replays are done, about 256 cycles. Walk visits and both crossbar lanes are locked out of T for that whole time, so a reserved-lane drain line of a promotion waits about 256 cycles. Today the fill beats hold T for 128 cycles, but after that the FIFO leaves one free T slot after each MSHR, so a drain line gets in within about five cycles when no walk is running. The worst wait of a drain roughly doubles, and the proposal looks at the rate only. | medium | Keep one T slot free for the walk and the crossbar after each MSHR's last replay, as the FIFO does today. That also keeps the pop out of the issue cycle (R1). The proposal's third and fourth scratch copies show that the gap costs nothing at two slots per line (0.283 with the gap, 0.282 to 0.283 without). | A bank test that fills 64 four-target MSHRs in one burst with a drain line offered on the reserved lane, which measures the drain's wait and fails above a stated bound. `promo_drain_mshr_full` (top level, 16x8) with hot lines added to the miss streams. |
| R3 | The measurement section says the bank test need not fail below 0.25 lines per cycle because the top-level `miss_stream` test holds that target. No top-level `miss_stream` exists in `dv/tb`, and the README's results and known issues do not list the rate. Today's 0.181 therefore fails nothing, and the README does not mention it. | low | Add the top-level test now with the two-banks-per-port figure, list it as known until the change lands, and state the missed figure in the README's known issues. Until then the proposal should not say that a test holds the target. | Top-level `miss_stream` at 4x2 and 16x8, marked known until the change passes it. |
| R4 | The proposal has the pipeline model stall a same-line access behind the installing replay, as behind a writer. The RTL has no such stall for a read as target 0, because the install writes the array and the line state in D. For a one-target MSHR, the install frees the MSHR in D, and a same-line write or atomic one cycle behind takes the line state from the D bypass and reads the array one cycle after the install wrote it. The model would never reach that case, because it holds the access until the install has left W. | low | Complete the line in the model's data stage together with the install, as the RTL does, and add no new stall. If the model keeps writing lines in its write-back stage, `protocol_model.rst` must say that this case is not covered. | `make model` with the new rule, and a bank test with a write and then an atomic to the line of a one-target MSHR entering T in the cycle of its install. |

## Cases worked with no fault

- **Same-line accesses during the fill.** A write, read or atomic to the line
  that reaches D between the beats, in the cycle of the last beat write or
  while the install is in T joins the target list through the CAM. A join in
  the same cycle as the last beat write sees `filled_q` still low, and the
  ready bit set by the beat covers it because the new `count_q` is in place
  by the time the pick reads it. An access that reaches T in the cycle the
  install is in D either joins (more targets remain) or, for a one-target
  MSHR, sees `cam_freed`, takes the installed state from the D bypass and
  reads the array one cycle after the install wrote it.
- **Joined writes and atomics behind target 0.** Target 0 is answered from
  the fill line without the joined writes, which is list order. A joined
  write or atomic right behind reads the installed array, and the existing A
  and W forwarding covers an atomic as target 0. A read behind an atomic
  install still waits one cycle in T.
- **Target 0 kinds.** Every allocation path in `rz_l2_decide` (read miss,
  atomic miss, read or short atomic on a partial line, system atomic refetch)
  puts a read or an atomic in slot 0, so the install never carries a write.
- **Dirty state of the install.** With the way taken as `CLEAN`, an atomic as
  target 0 gets `base_mask` of zero and a new mask of its word, which also
  drops the dirty row the victim left in that way. With the way taken as
  `DIRTY` for a merged line, the partial mask is kept and the line stays
  dirty, so a later write-back carries only the written bytes.
- **Partial-line merge.** A save in M and a beat in one cycle always belong
  to different MSHRs, because a beat comes at least three cycles after its
  own allocation's save. They use the saved-line RAM's two ports, and the
  merged beat goes to the fill-line RAM, so no port is shared. A second merge
  of one line only happens after a failed fill has freed the first MSHR, and
  its new beats overwrite the fill-line entry before its install reads it.
- **Retire buffer.** The only buffered copy that can exist for the installed
  way is the victim's line or the partial line from before the allocation.
  Both are replaced by the install. A pop of the same entry in the install
  cycle is excluded by the sub-bank check, provided the install drives the
  data array's access signal like a fill does today. A pop one cycle earlier
  is simply overwritten by the install. A W-stage push to that way in the
  install cycle cannot happen, because every writer of the line is in the
  target list and the victim's writers left long before.
- **Fill errors.** An error on the first beat, the last beat or both sets
  `err_q` no later than the last beat sets the ready bit, so the install flag,
  taken at issue, is never set on a failed fill. The array and any buffered
  victim copy are left alone, and the joined writes land on a partial or
  invalid way whose other bytes do not count. A join in the same cycle as the
  first error beat is accepted and gets the error, like a join one cycle
  earlier does today.
- **Walks.** The way stays pending from allocation to the last replay, so a
  flush, invalidate or fence walk skips it and waits for one MSHR as before.
  A system atomic's refetch installs as target 0 and then starts its single
  visit as today. The round-robin ready set keeps the bound of 63 other
  MSHRs ahead of a held way's MSHR, whether the arbiter's pointer moves at
  each issue or at the last one, so `L2WayWaitCycles` still holds. The pick
  can move to a newly ready MSHR between two targets of another, which only
  interleaves replays of different lines.
- **Reset between the beats.** The beat registers, the MSHRs and the ready
  bits are reset and the memory port is reset with the bank, so no beat of
  the old read arrives later. The fill-line RAM entry of a reused MSHR is
  read only after both beats of its own read.
- **Full queues.** An install held for response room waits in T and reads
  the fill-line RAM only when it leaves. An atomic as target 0 is held by the
  retire-buffer check like any writer. The install evicts nothing, so a full
  write-back queue does not touch it. With all 64 MSHRs ready, the arbiter
  serves each once per turn.
- **Detector.** The install is a replay, so the detector sees target 0 in T
  as it sees today's first replay, and fill beats no longer stall it.
- **Budgets.** A 256-bit port moves one beat per cycle and a line is two
  beats, so two banks per port need 0.25 lines per cycle each, and 50 lines
  in flight at 200 cycles. Two slots per line give a ceiling of 0.5, so the
  MSHRs become the limit, (64 - 3) / 211 = 0.29, which matches the 0.283 of
  the scratch copy. The fill-line RAM is 2 x 64 x 256 = 32 Kbit per bank,
  as claimed, and we found no cheaper layout that avoids a second write port.
  Its read starts in T and its data is used in D (218 ps from the macro, then
  the write data of the data halves, the retire entries and
  `forward_line_q`). That is the same shape as today's path from the
  saved-line RAM through the keep mux into the array in `u_data`, whose worst
  slack is +1,036 ps. The read enable comes from `t_advance`, like the target
  RAM's read enable through `replay_ready` today, and that path crosses two
  units, which the synthesis flow does not time.
