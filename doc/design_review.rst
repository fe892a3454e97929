Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and saw only the requirements and the plan. Each finding below comes
with a concrete failing case. The table keeps the case, its severity, the fix
that went into the architecture, and the test or run that covers it. A test
that has not been written yet is marked as open, with the rule and the part
it still needs.

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - CU X has a miss in flight to line A with old data when its promoted
       acquire invalidates the L1. A load of A after the acquire waits on that
       miss and returns the old value.
     - high
     - A miss entry marked no-install takes no new waiters, so the later load
       allocates its own entry.
     - ``dr1_mp_inflight`` (top), ``dr1`` (L1 unit)
   * - DR2
     - X loads A (miss in flight), stores to A (WCB only), and a third load
       waits on the miss, which installs the old line. The store is lost from
       the L1.
     - high
     - A store or atomic to a line with a fill in flight marks the fill
       no-install.
     - ``dr2_load_store_load`` (top), ``dr2`` (L1 unit)
   * - DR3
     - Two partial writes to one line a cycle apart both read the old line,
       so the second puts old bytes back. Likewise an atomic then a write, and
       two write misses that allocate two ways.
     - high
     - Same-line bypass or tag-stage interlock in the bank pipeline.
     - ``dr3_same_line_writes`` (top), ``dr3`` (bank unit)
   * - DR4
     - A wg barrier of release RMWs. The last CU's acquire reads its own RMW,
       whose release sequence holds other CUs' writes, and gets no
       invalidate. Also a release fence followed by a relaxed atomic flag
       store.
     - high
     - Detector entries keep a writer mask. Only a hit with writer mask {X}
       skips the invalidate.
     - ``promo_dr4_barrier`` (top)
   * - DR5
     - Invalidate-all clears the detector after draining Y. Y then stores and
       wg-releases F, and X's acquire of F is not promoted.
     - high
     - The detector is never cleared while the block runs.
     - ``dr5_inval_promotion`` (top level): invalidate-all runs while three
       wg-scope messages pass, released before, during and after the walks.
       ``dr5_inval_detector`` (top level): the release lands while the
       command waits for a slow L1 drain, before any walk starts, and the
       data stays in Y's WCB. It fails on a copy whose detector is reset
       while the banks take an invalidate-all
   * - DR6
     - Bank 0's drain of Y has taken its snapshot. Y stores C and releases F2
       at bank 1, whose command merges into the running drain, so bank 1's
       drain-done misses C.
     - high
     - A command that arrives after the snapshot waits for the next drain.
     - ``dr6`` (L1 unit), ``make model`` (message model, scenario 5),
       ``promo_dr6_two_banks`` (top)
   * - DR7
     - Y stores W=0 into its WCB, a relaxed atomic add to W runs at the L2 on
       the old value, and the WCB line later overwrites the sum.
     - high
     - Every atomic drains its line's WCB entry first on the same lane and
       drops the L1 copy.
     - ``dr7_store_atomic`` (top), ``dr7`` (L1 unit)
   * - DR8
     - A flag written with a plain store stays in the WCB below the high-water
       mark and the consumer spins for ever.
     - high
     - A WCB age limit, 1,024 cycles by default.
     - ``dr8_plain_flag_spin`` (top, cycle watchdog), ``dr8`` (L1 unit)
   * - DR9
     - One reserved credit per bank returns about 8 cycles after its line
       leaves, so 16 dirty lines in one bank miss the promotion budget.
     - medium
     - Drain lines also use the normal lane when it holds only drain traffic.
     - ``dr9`` and ``lane_behind`` (L1 unit), ``promo_latency`` (top, 16x8,
       fails above 48 cycles plus 4 per dirty line)
   * - DR10
     - A drain line queued behind the releaser's own load miss to the same
       line is acknowledged only after the fill, about 230 cycles.
     - high
     - A write is acknowledged when it joins a target list.
     - ``dr10_drain_inflight`` (top, agent-scope drain), ``dr10`` (bank unit)
   * - DR11
     - Maskless single-port arrays make every write take two slots, so more
       than about 18% stores miss the 85% throughput target.
     - high
     - Four set-interleaved data sub-banks, a write-retire buffer, line state
       in flops and no dirty-mask read on a read hit.
     - ``dr11_throughput`` (top, functional part and a printed figure)
   * - DR12
     - With two sync slots, eight unpromoted acquires from one CU finish later
       than eight relaxed atomics.
     - medium
     - ``sync_slots`` defaults to 4. The loaded case is reported as a figure.
     - ``sync_slots`` (L1 unit, the limit), ``promo_acquire_latency`` (top,
       fails when an unpromoted acquire takes longer than a relaxed atomic,
       and prints the loaded figure)
   * - DR13
     - A write-back queue that holds entries until B allows 0.08 lines per
       cycle against 0.5 needed.
     - high
     - The data entry is freed at the last W beat and the address waits in an
       outstanding-write table until B.
     - ``dr13_readthrough`` (top), ``bw_write`` (port unit)
   * - DR14
     - Y's release store allocates a partial line for flag F, and X's acquire
       of F misses to memory.
     - high
     - Word accesses hit a partial line when their bytes are dirty. Other
       reads of a partial line merge the fill under the dirty bytes, with one
       memory read and no write-back.
     - ``dr14_partial_flag`` (top), ``dr14``, ``merge_read`` and
       ``merge_join`` (bank unit)
   * - DR15
     - A fill returns SLVERR while a drain write waits in its target list, and
       the acknowledged write is dropped.
     - high
     - Writes in the target list are still performed as a partial dirty line.
       Reads and atomics get the error. A partial line whose merged fill
       fails keeps its dirty bytes.
     - ``dr15`` and ``merge_error`` (bank unit), ``err_axi_rd`` (top, a read
       error with the final memory check)
   * - DR16
     - At a bank with full MSHRs, Y's load at its crosspoint head loses every
       freed MSHR to other CUs, and a drain line behind it waits without
       bound.
     - high
     - A refused CU is owed an MSHR and freed MSHRs go round-robin to owed
       CUs first. A grant lapses at the CU's next access in D, so an owed CU
       whose head is held up by something else does not leave MSHRs idle.
     - ``mshr_full`` (bank unit, finishing only, no wait bound measured),
       ``mshr_owed`` (bank unit, twelve owed CUs refused on one hot line,
       outstanding reads averaging at least 60 of 64 while eight of them wait
       on its full target list, and 56 measured when a grant was held until
       the CU committed), ``mshr_idle``
       (bank unit, fifteen CUs streaming misses with hot lines and system
       atomics, at least 56 of 64 on average, 61 measured before and after
       the change),
       ``promo_drain_mshr_full`` (top at 4x2 and 16x8, a promotion with every
       MSHR of the bank busy, bounded by the watchdog)
   * - DR17
     - An invalidate walk drops a partial line whose fill is in flight, and
       the fill then returns memory data without the dirty bytes.
     - high
     - The walk revisits a way with an active MSHR after its fill and targets.
     - ``walk_dr17``, ``walk_inval``, ``walk_race``, ``walk_starve`` and
       ``walk_way_reuse`` (bank unit), ``maint_traffic`` (top level, flush
       and invalidate-all under random traffic)
   * - DR18
     - Y wg-releases F, X reads F with a relaxed atomic and issues an acquire
       fence, and nothing drains Y.
     - high
     - An acquire fence goes to every bank and waits for every pending CU in
       each slice.
     - ``promo_dr18_fence`` (top)

Findings of the second review
-----------------------------

These cases were found by reading the plan. They are settled in the
specification and the protocol model, and each one gets a directed test. The
last two rows were found by the pipeline model of the promotion protocol
rather than by reading.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR19
     - Flags A and B share one 8-byte detector entry. X's release store to A
       resets the writer mask to {X}, so X's acquire of B, which reads Y's
       value, gets no invalidate and X reads stale data.
     - high
     - Pending and writer masks are kept per 4-byte half. An 8-byte access
       uses both halves, and a half that an allocating write did not touch
       starts with every CU in its writer mask.
     - ``make model`` (message model, scenario 2), ``promo_shared_word_mask``
       (top)
   * - DR20
     - Relaxed system-scope atomics stay in the L2. A host polling memory never
       sees a flag stored that way, and a poll loop never sees the host's
       write.
     - high
     - Every system-scope atomic, relaxed ones included, writes back a dirty
       copy, reads its line from memory and writes its result through before
       it answers. It needs no all-bank walk.
     - ``sys_atomic`` (bank unit), ``system_release`` and
       ``system_acquire`` (L1 unit), ``system_writeback`` (top)
   * - DR21
     - W1 on CU Y sends an agent release add after its drain, while W2 on Y
       stores d and sends a wg release add first. W1's add clears Y's pending
       bit though no drain covered d.
     - high
     - A release never clears a pending bit. Only a completed drain that
       covers every processed release of that CU does.
     - ``make model`` (message model, scenario 3),
       ``promo_agent_release_pending`` (top)
   * - DR22
     - A store joins the target list of a miss allocated before an invalidate
       walk and is acknowledged. The miss becomes no-install and the store's
       bytes are lost with the fill.
     - high
     - A no-install MSHR drops only the clean fill bytes and keeps the results
       of its queued writes and atomics as a partial dirty line, which the
       walk writes back when it revisits the way.
     - ``walk_dr17`` (bank unit). The bank meets the rule by waiting: the walk
       skips a way with an active MSHR and, after the fill and targets, writes
       back the bytes the targets changed and drops the line
   * - DR23
     - A counter used only by CU X with wg acq_rel adds allocates with every
       CU in its writer mask, so every later acquire of X flushes its own L1.
     - medium
     - A per-CU seen bit per entry half, set when that CU's flagged response
       leaves with no other writer since, and cleared by another CU's write.
       While it is set the invalidate flag is left off.
     - ``make model`` (message model, scenario 8), ``promo_own_acquire``
       (top, the second acq_rel add keeps the L1 valid)
   * - DR24
     - The detector is read in the tag stage and written in the data stage, and
       the plan names no stall or bypass between them. A release and an
       acquire to one entry that replay back to back after a miss let the
       acquire leave before Y drains.
     - high
     - The access behind takes the data-stage write of the same set by
       bypass. The write is registered into M, and both the D view of the
       next access and the tag-stage read of the one after it take the write
       from that register.
     - ``make model`` (pipeline model, scenario 1),
       ``promo_detector_back_to_back`` (top)
   * - DR25
     - A refused atomic leaves a gap in a stream of same-line atomics. If
       forwarding only covers the access just ahead, the next atomic reads
       the array before the older result has been written.
     - high
     - An atomic in the tag stage goes on behind older same-line atomics in
       any later stage, taking the newest line by bypass.
     - ``make model`` (pipeline model, scenario 1),
       ``promo_atomic_refused_gap`` (top)

Findings of the fill path review
--------------------------------

The change that moved fill beats out of the bank pipeline and installs each
line with the replay of its first target was reviewed in the same way before
its RTL was written. The reviewers worked each case cycle by cycle on the
proposed design and made one timing run of the proposed ready set.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A ready set of 64 MSHRs with a round-robin arbiter whose pick pops in
       the cycle of its last issue misses the 2.5 ns clock by 509 ps in the
       MSHR file. The path runs from the arbiter's pointer through its two
       64-bit carry chains and the target-count muxes to the last-issue
       compare and back into the pointer.
     - high
     - The pick is made a cycle ahead into a pick register, which loads
       only when it is empty, and a head register takes the pick and issues
       its targets as the FIFO head did, so no path runs from the pick into
       the head's compare or back. The round-robin pick is two find-first
       trees instead of ``rz_rr_arb``. With the pick registered but still
       made by ``rz_rr_arb``, the path from its pointer through both carry
       chains to the ready bits missed 2.5 ns by 630 ps, in a run of
       ``syn/synth.sh`` on the MSHR file alone, on a copy whose port budgets
       treat every MSHR port as flop to flop.
     - ``mshr_full``, ``mshr_owed``, ``mshr_idle``, ``beat_join`` and
       ``miss_stream`` (bank unit). In the same kind of run with the trees,
       every flop-to-flop path of the MSHR file meets 2.5 ns, the worst with
       240.6 ps to spare. Its port paths were not judged, because the copy's
       budgets are not the project's, and ``make synth`` has not been run on
       this version.
   * - R2
     - 64 MSHRs with four targets each fill back to back. With no gap
       between MSHRs, replays hold T for about 256 cycles, and a drain line
       on the reserved lane waits as long.
     - medium
     - The head pops in the cycle after its last issue, which leaves T one
       free cycle after each MSHR, as the FIFO did.
     - ``drain_wait`` (bank unit), which fails above six cycles of wait,
       ``promo_drain_mshr_full`` (top)
   * - R3
     - The bank test only reported the rate against 0.25 lines per cycle,
       and no other test held that target.
     - low
     - The bank test fails below 0.25 lines per cycle in either phase.
     - ``miss_stream`` (bank unit), 0.277 and 0.280 lines per cycle
   * - R4
     - The pipeline model stalled a same-line access behind the installing
       replay as behind a writer. The RTL has no such stall, so the model
       never reached a write or atomic that takes a one-target MSHR's line
       from the D bypass one cycle after the install.
     - low
     - The model completes the line in its data stage with the install and
       adds no stall.
     - ``make model`` (pipeline model), ``install_atomic`` (bank unit)

Findings of the unit boundary review
------------------------------------

The change that registers every signal between two units on one side
("Unit boundaries" in the microarchitecture document) was reviewed in the
same way before its RTL was written. The reviewer worked each case through
the specification cycle by cycle and recomputed the budgets that depend on
the credit loops.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - B1
     - A releasing CU holds 16 dirty lines, all in the flag's bank, at
       ``xbar_depth`` 1. It has one reserved and one normal slot to that
       bank, so its lines leave in pairs once per credit loop. The boundary
       registers lengthen the loop by three cycles and the fixed path by
       six, and the promoted acquire takes about 116 cycles against
       48 + 4 x 16 = 112.
     - high
     - The reserved request lane has two slots per pair, and a sender may
       spend a registered credit pulse in the cycle it sees it.
     - ``promo_latency`` (top, 16x8): 106 cycles for 16 lines in the flag's
       bank, and 31, 46 and 74 cycles for 0, 1 and 8 lines
   * - B2
     - Read literally, the bank's response output register was free only in
       the cycle after its flit was sent, so a bank could send one response
       every two cycles, which caps random hits at 50%.
     - medium
     - The register loads again in the cycle its flit is on the wire. The
       credit return is named after the crossbar's output register for the
       L1.
     - ``l2_hit_random`` (top, 16x8), 99.4% of one access per bank per
       cycle, and ``throughput`` (bank unit), one read hit per cycle
   * - B3
     - All 64 MSHRs are ready with four targets each, so T is free one
       cycle in five. The bank's input buffer holds two normal flits and a
       third stands in the crossbar's offer register when a drain line
       reaches its reserved slot. The drain line waits for all three, about
       12 cycles.
     - medium
     - The input buffer sends reserved-lane flits to T first. The wait is
       bounded by three free T cycles of normal traffic, and the
       specification states it.
     - ``drain_wait`` (bank unit, normal reads offered beside the drain
       lines, bound 16 cycles, worst seen 12), ``buffer_retry`` (bank
       unit), ``promo_drain_mshr_full`` (top)
   * - B4
     - The L1's ready is a flop and its front end serves fills first. A
       request accepted in the cycle a fill reaches the front end has
       nowhere to go and is never answered.
     - medium
     - The L1 takes CU requests into a two-entry buffer behind the ready.
     - ``fill_handshake`` and ``reset_first`` (L1 unit), random top-level
       tests (one response per request)
   * - B5
     - The memory port's write-back queue is held full by AWREADY, and a
       write-back of dirty line L waits in the port's new per-bank buffer.
       A refetch of L finds no match in the queue or the
       outstanding-write table and reads stale memory. A drain has the
       same blind spot.
     - high
     - A write-back in the port's buffer counts as handed over, reads are
       compared with that buffer too, the port's drain covers it, and the
       bank raises its drain request once every write-back it held when
       the walk's last visit settled, its output register included, has
       been handed over.
     - ``raw_same_cycle`` and ``drain_same_cycle`` (memory port unit),
       ``system_writeback`` and ``maint_traffic`` (top)
   * - B6
     - An APB setup phase in the cycle the internal reset releases is
       sampled while the control block's decode flops are still in reset,
       and its access phase is never answered.
     - medium
     - An access phase whose setup phase was not decoded is decoded then
       and answered with one wait state.
     - ``make test-ctrl``, whose APB sequences include accesses whose setup
       or access phase meets a reset and check the one wait state
   * - B7
     - The crossbar section kept reasons and figures that the change voids
       (the packing reason, the promotion figures at depth 1 and 2, the
       timing of the done).
     - low
     - The section was restated from the new figures.
     - reading of the microarchitecture document against the README

Findings of the retiming review
-------------------------------

The L1 and the bank were retimed for 400 MHz inside the units: writes of
the WCB, the miss table, the L1 tags and the bank's tag and dirty rows
moved a cycle later behind registers, with bypasses for the reads in
between, and picks were registered with both candidates. Each change keeps
the unit's ports cycle-exact, which the unit testbenches compare (the bank
by tracing every output of its 41 tests against the earlier RTL, the
crossbar by its result lines at a fixed seed). This review came after the
RTL had been written, on the merged tree, and worked the delayed writes
through the RTL cycle by cycle: a store followed in the next cycle by a load,
a second store, a drain snapshot and a flash invalidate; a fill's tag write
beside a lookup of the same set and two fills to one set in consecutive
cycles; a taken CU request with one free buffer slot; a bank queue push
through the staging register as the head pops; a bank request in D that
hits a way whose new tag or dirty mask is still in M, two partial stores in
consecutive cycles, an eviction victim picked while an install is in M, a
walk visit right after an install, a write-retire read in the cycle of a
pop, and the bank's reset copies. All of them were found handled, and the
only finding was in the formal set.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - After the bank's D decision got its own request copy, the walk
       harness still connected the removed ``line_o`` of ``rz_l2_decide``,
       so the ``walk`` set failed to build and proved nothing.
     - medium
     - The harness follows the bank's wiring again: the decision reads the
       tag stage's request copy, the tag stage and walk engine run on copies
       of the bank's registered resets, and the bank's select between the
       RAM rows and the rows written in M is copied with both rows free.
     - ``make formal``, set ``walk`` (unbounded, and its planted fault in
       ``dv/formal/faults.sh``)

Findings of the fence flit and control reset review
---------------------------------------------------

Two changes were reviewed before their RTL. In the first, an acquire fence
that is pushed into every bank's queue leaves the L1 as one flit to every
bank that can take it, instead of one flit per bank in round-robin order,
which had served the flag's bank last and cost a promoted fence up to seven
cycles. In the second, the control block takes a reset of its own that
asserts and releases just after clock edges, so that an APB master that is
not reset never sees ``PREADY``, ``PRDATA`` or ``PSLVERR`` change between
edges. The reviewer worked fences against drain traffic, credits and
system-scope fence steps, and every phase of an APB transfer against the
timing of ``rst_ni``, short pulses and power-up.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - The first proposal sent one flit to all banks only when every bank's
       head was the fence. If one bank had a drain line or no credit in that
       cycle, the round-robin pick sent one copy alone, the heads no longer
       matched, and the rest left one per cycle as before (at least 114
       cycles at 16x8 with 16 dirty lines).
     - medium
     - The L1 sends a bank mask. When the pick is a fence copy, every other
       bank whose head is the same fence and can send in that cycle joins
       the flit, and the banks left out go later.
     - ``promo_latency`` (top, fence form), ``fence_group`` and
       ``fence_split`` (L1 unit), ``fence`` (crossbar unit), ``make formal``
       set ``xbar``
   * - F2
     - The first proposal sampled the synchronizer's first stage for the
       control reset. An ``rst_ni`` pulse that ends just before the next edge
       could reset every unit but not the control block, which then kept
       ``BUSY`` set for a maintenance command that no bank would finish.
     - high
     - The two control reset flops sample the main synchronized reset, which
       is low for the whole cycle before its release, so every pulse that
       resets the units reaches them.
     - ``reset_short_pulse`` (top) for pulses between two edges, which fails
       in every round with ``BUSY`` still set on a copy whose control reset
       samples ``rst_ni`` itself. A pulse that ends inside a flop's setup
       time cannot be simulated without delays, so that case rests on the
       argument in the fix
   * - F3
     - The proposed outcomes said both that a transfer ending at the second
       edge after the assertion completes against the old registers and that
       one whose setup phase is sampled at release edge 1 waits for the reset
       values, which a short pulse makes the same transfer.
     - medium
     - The specification states the outcomes against the edges E1 to E3 after
       the fall of ``rst_ni`` and the release edges, gives the one edge (E3)
       whose outcome is free, and lets every other transfer wait for edge 6.
     - ``reset_apb_edge_assert``, ``reset_apb_edge2`` and
       ``reset_apb_in_reset`` (top)
   * - F4
     - At power-up, and from random initial state in the testbench, the
       control block's flops start at random values while the rest of the
       block is held in reset, so ``PREADY`` is undefined and the control
       block's assertions fire on random state.
     - medium
     - The specification requires the APB master to keep ``PSEL`` low until
       ``clk_i`` has made three rising edges with ``rst_ni`` low. The control
       block's assertions start at its first reset, and the top's assertion
       holds ``PREADY`` low only while the control reset is asserted.
     - every top-level test, which starts from random state with assertions
       on
   * - F5
     - ``irq_o`` came from control-block flops only, so it stayed at its old
       level for two edges after ``rst_ni`` fell and could show a pulse
       shorter than a cycle when a write of ``IRQ_ENABLE`` completed just
       before the control reset.
     - medium
     - ``irq_o`` is ANDed with the top's enable flop, which clears with
       ``rst_ni``.
     - ``reset_apb_edge_assert`` (top), whose monitor holds ``irq_o`` low
       from the fall of ``rst_ni``
   * - F6
     - The proposal added an input flop to every input from the units,
       which would have delayed every event counter by a cycle against the
       specification.
     - low
     - No flop is added. Events and error valids already enter a flop of
       the control block, and the two done inputs enter its maintenance
       state flops before anything reaches the APB response.
     - ``evt_counters`` and ``evt_wrap`` (top), ``make test-ctrl``

Findings of the L1 timing review
--------------------------------

The L1 was restructured to shorten its paths at 400 MHz without changing
what it does at its ports in any cycle. Bank queues write a staged entry
before the pick is known, the WCB send is selected by the one-hot grant, the
miss table learns of a send a cycle after the pick, a miss entry's flags are
written into the first free entry in every cycle and a picked waiting
entry's bank-wait bits and hazard while it is picked, both registered WCB
pick candidates are compared with the select after the compares, and a fill
record carries its set. The change was read after its RTL by a reviewer who
had not seen it. The reviewer read every reader of the moved state and ran
the L1 unit tests of both trees side by side with a monitor of every port,
102 runs at the first integrated tree and 15 at the second, whose port
traces matched cycle for cycle. No finding was a bug.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The miss table's ``sent`` bit is now set a cycle later, which shortens
       the window in which the lane assertion sees a request as in flight,
       and nothing checked that a fill never finds its entry unsent.
     - low
     - The lane assertion's comment gives the cycle from which an entry
       counts as sent, and ``fill_sent_a`` in the miss table fails any fill
       of an entry whose send is not recorded.
     - every L1 unit and top-level test with assertions on
   * - T2
     - Two new assertions in the issue stage only restated the register
       that makes the delayed miss send.
     - low
     - Both were removed; ``miss_send_flit_a`` checks that the flit follows
       the send with the same id.
     - every L1 unit and top-level test with assertions on
   * - T3
     - A waiting atomic handed to its bank queue while a reserved-lane
       write of its line is unacknowledged never occurred in any test, and
       that is the hazard logic the change rewrote.
     - medium
     - A directed test holds every sync slot and the write's acknowledgment,
       frees a slot, and fails unless the atomic's flit comes after the
       acknowledgment. It fails on a copy whose miss table drops the pick's
       hazard. A copy whose sequencer drops the hazard of the WCB line that
       the atomic closes still passes, because no line of the atomic's
       address is open in the test.
     - ``atomic_behind_reserved`` (L1 unit, all three builds). The case of
       an open line closed with the atomic is open
   * - T4
     - Style: the new queue module began with a five-line summary, two
       paragraphs of the microarchitecture were not rewrapped, and mutant
       M027's line number was stale.
     - low
     - The header is one line and its rule sits beside the storage, the
       paragraphs are rewrapped and M027 points at its line.
     - ``make mutants`` (M027 is waived and not run)

Findings of the bank timing review
----------------------------------

Two changes of the bank's pipeline for timing were each read before their
RTL by a reviewer who had not seen them, with the requirements, the
specification and the proposal. The detector slice's table is now written
in M from registers (BD rows). The move of the tags' line state write from
D to M (BT rows) was reviewed but is not in the RTL, so its findings stay with
that change and are open.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 25 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - BD1
     - The planted fault of the formal set ``detector`` sits on the
       pending-clear line that the change removes, so the fault script
       would stop with its line not found.
     - medium
     - The fault moved to the load of the registered clear, the same fault.
     - ``dv/formal/faults.sh`` (not part of CI)
   * - BD2
     - The formal set ``detector`` maps its two words to different sets at
       8 entries, so it never has two entries in one set and never evicts,
       and it cannot reach the new bypasses.
     - medium
     - Not changed. The change was checked by comparing every output of the
       bank, cycle by cycle, against the old RTL in every test of
       ``make test-l2``, and every ``make test-det`` test runs the new
       assertions ``hit_view_a`` and ``view_current_a``.
     - open for the formal set
   * - BD3
     - The slice alone was to be timed with ``d_perform_i`` at 1,875 ps,
       earlier than it arrives in the bank, and the bank's worst slack
       cannot show the gain because the tags set it.
     - medium
     - The detector's groups of endpoints were read in a whole-bank run of
       ``make synth SYN_UNITS=rz_l2_bank``. After ``repair_design`` the
       table is at +941.1 ps, the set copied in T at +599.6 ps and the new
       M register's entry at -88.4 ps. The bank as a whole is at
       -1,862.9 ps with 14,993 failing endpoints.
     - ``make synth SYN_UNITS=rz_l2_bank``
   * - BD4
     - No directed test makes the access two behind read a set written in
       M, a write or an eviction of an entry in the cycle its parked
       response leaves, or a drain-done in M under an acquire fence.
     - low
     - Not changed, and how often the tests reach these cases was not
       counted.
     - open
   * - BD5
     - The detector document still said that the tag-stage read takes the
       data-stage write of the same cycle, and so did the fix of DR24.
     - low
     - Both texts describe the M register and its bypasses. The pipeline
       model of ``make model`` still models the same-cycle bypass, which
       gives the same order at the slice's ports, and was not rerun.
     - this document
   * - BT1
     - Writing the fields of the first free MSHR every cycle overwrites
       entry 0 when all 64 are valid, because the free search then gives 0.
     - high
     - Write only when the search finds a free entry.
     - open, the change is not in the RTL
   * - BT2
     - The formal set ``tags`` assumes that T never reads the set in M, so
       it cannot reach the new forward of the line state write.
     - medium
     - Relax the assumption and compare each read with the arrays a cycle
       later.
     - open, the change is not in the RTL
   * - BT3
     - The formal set ``walk`` would prove a copy of the new M flops, which
       would sit in the row stage outside its harness.
     - medium
     - Keep the M register and the D bypass in ``rz_l2_tags``.
     - open, the change is not in the RTL
   * - BT4
     - Mutants M018, M021 and M022 sit on lines that the change moves or
       repeats.
     - medium
     - Move each row to its new line, and prove M022 again.
     - open, the change is not in the RTL
   * - BT5
     - The move alone cannot close 1.9 ns, because the late decision also
       reaches the detector, the data array's address, the MSHR enables and
       the row stage.
     - medium
     - Report the slack per group of endpoints before and after.
     - open, the change is not in the RTL
   * - BT6 to BT9
     - The PLRU bypass adds a tree update, PLRU hazards are reached but not
       checked, two assertions can be written against the arrays alone, and
       four documents need the new stage.
     - low
     - As stated.
     - open, the change is not in the RTL

