Synthesis and timing
====================

The design targets 400 MHz (a 2.5 ns clock) on ASAP7 at the slow corner (SS,
0.63 V, 100 C) with the RVT cells. ``make synth`` synthesizes each unit on its
own with Yosys and the slang front end, then buffers, sizes and times it with
OpenROAD. The whole design is too large to take in one piece, and so is the
crossbar at 16 CUs and 8 banks (about 1.8 million cells), so the crossbar is
timed as one bank column (``rz_xbar_req_bank``) and one CU row
(``rz_xbar_rsp_cu``). The whole L2 bank ran out of memory in Yosys, so it is
timed instance by instance. A unit named ``rz_l2_bank.u_mshr`` is the
bank's MSHR file, elaborated inside the bank so that it has the bank's
parameters and then synthesized on its own. Every unit is built at the
default configuration of 16 CUs and 8 banks.

Flow
----

``syn/synth.sh <unit> <dir>`` runs these steps:

1. Yosys reads ``rtl/rz_scc.f`` with ``read_slang`` and keeps the hierarchy.
   Every module is mapped by ABC on its own (``strash``, ``dc2``, ``map``
   with a 2,500 ps target), because ABC did not finish on the flattened
   bank. Small memories are mapped to flops before ``synth`` runs, because
   Yosys's memory optimisation stalls on the write-retire buffer's array.
2. A RAM wrapper that holds more than 4,096 bits becomes a black box with the
   timing of the platform's fakeram macros (218 ps clock to output, 50 ps
   setup and hold) and no area. Only ``rz_ram_sp`` and ``rz_ram_1r1w`` are
   large enough, among them the L2 data halves and the bank's saved-line
   RAM. Neither has a write mask, like the fakeram.
3. OpenROAD reads the netlist with the ASAP7 LEFs and libraries, sets up a
   floorplan at 30% utilization and buffers every port. The cells get the
   global placer's initial placement only, which gives buffer trees a rough
   location and takes seconds. ``repair_design`` (maximum fanout 16, the
   libraries' slew and capacitance limits) and ``repair_timing -setup`` then
   run, and the timing is reported.

The wire model has no parasitics: delays come from pin capacitance and cell
tables alone. The initial placement puts the cells in a tight cluster, so it
says little about wire length, and estimating parasitics from it would not
be more honest. Real wires will cost some of the slack reported here, most of
all on the long nets between a unit's ports and its storage.

Ports have no external delay, so a path from an input to a flop or from a
flop to an output gets the whole cycle inside the unit. Paths that cross two
units in one cycle (for example the L1's request flit into the crossbar's
crosspoint buffers) are therefore not checked as a whole. The reset input is
timed through its recovery checks once it is buffered.

``syn/report.sh`` prints one line per unit from the reports in
``build/syn/<unit>/timing.rpt``. It fails a unit that did not finish or whose
report lacks a figure, and it exits non-zero when a slack is negative.
Every unit has 20 minutes (``SYN_TIMEOUT``), and the units run one after the
other.

Results
-------

The figures below come from ``make synth`` with the reports in
``build/syn``, printed by ``syn/report.sh``. The slack is the worst setup
slack after ``repair_timing``, and a unit that did not finish inside its
time limit is marked so.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area without RAMs (um2)
     - Slack before buffering (ps)
     - Worst setup slack (ps)
     - Total negative slack (ps)
     - Worst path
   * - ``rz_ctrl``
     - 3,984
     - 421
     - -247.7
     - +1,078.7
     - 0.0
     - ``apb_req_i[51]`` to ``event_count_q_$_DFF_PN0__Q_64``
   * - ``rz_mem_port``
     - 40,292
     - 5,684
     - -8,777.4
     - +501.9
     - 0.0
     - ``u_owt/valid_q_$_DFF_PN0__Q_3`` to ``u_owt/tag_q[27]_$_DFFE_PP__Q``
   * - ``rz_l1``
     - 208,320
     - 28,307
     - -118,507.4
     - -1.1
     - -1.1
     - ``u_miss/state_q_$_DFF_PN0__Q_33`` to ``u_array/g_tag[3].u_tag_ram/memory_q[8]_$_DFFE_PP__Q_23``
   * - ``rz_xbar_req_bank``
     - 166,909
     - 24,725
     - -30,451.5
     - +801.4
     - 0.0
     - ``u_arb_normal/priority_q_$_DFFE_PN1P__Q`` to ``offer_q_$_DFFE_PP__Q_387``
   * - ``rz_xbar_rsp_cu``
     - 69,478
     - 10,247
     - -14,758.0
     - +1,214.1
     - 0.0
     - ``g_bank[0].u_xpoint/u_normal/count_q_$_DFFE_PN0P__Q_1`` to ``rsp_q_$_DFFE_PP__Q_431``
   * - ``rz_l2_bank.u_tag_stage``
     - 14,594
     - 1,754
     - -23,012.0
     - +1,270.9
     - 0.0
     - ``t_req_q_$_DFFE_PP__Q_638`` to ``d_req_q_$_DFFE_PP__Q_307``
   * - ``rz_l2_bank.u_decide``
     - 7,172
     - 669
     - -2,797.7
     - +707.1
     - 0.0
     - ``req_i[623]`` to ``line_state_o[1]``
   * - ``rz_l2_bank.u_row_stage``
     - 15,120
     - 2,035
     - -13,667.9
     - +1,555.1
     - 0.0
     - ``dirty_write_i`` to ``m_dirty_row_q_$_DFFE_PP__Q_73``
   * - ``rz_l2_bank.u_exec_stage``
     - 24,219
     - 2,722
     - -10,696.4
     - +9.7
     - 0.0
     - ``a_req_q_$_DFFE_PP__Q_589`` to ``m_line_o[447]``
   * - ``rz_l2_bank.u_data``
     - 56,188
     - 7,070
     - -21,790.3
     - +1,036.3
     - 0.0
     - ``read_i`` to ``g_sub[2].g_half[1].u_ram``
   * - ``rz_l2_bank.u_mshr``
     - 57,147
     - 7,842
     - -24,271.8
     - +9.3
     - 0.0
     - ``u_ready_fifo/read_ptr_q_$_DFFE_PN0P__Q_2`` to ``u_ready_fifo/storage_q[10]_$_DFFE_PP__Q_2``
   * - ``rz_l2_bank.u_detector``
     - 88,534
     - 12,075
     - -41,728.9
     - +48.4
     - 0.0
     - ``d_copy_q_$_DFFE_PN0P__Q_97`` to ``u_promo/fresh_q_$_DFF_PN0__Q_798``
   * - ``rz_l2_bank.u_walk``
     - 5,817
     - 671
     - -4,600.3
     - +1,758.3
     - 0.0
     - ``state_q_$_DFFE_PN0P__Q_1`` to ``left_q_$_DFF_PN0__Q_2``
   * - ``rz_l2_bank.u_tags``
     - 53,198
     - 5,914
     - -31,359.9
     - +1,433.3
     - 0.0
     - ``update_set_i[2]`` to ``plru_q_$_DFFE_PN0P__Q_458``
   * - ``rz_l2_bank.u_rsp_queue``
     - 39,177
     - 5,006
     - -22,668.2
     - +12.9
     - 0.0
     - ``valid_q_$_DFF_PN0__Q_1`` to ``cu_count_o[43]``
   * - ``rz_l2_bank.u_wb_queue``
     - 12,983
     - 1,786
     - -4,881.7
     - +1,830.7
     - 0.0
     - ``tail_q_$_DFFE_PN0P__Q_1`` to ``data_q[0]_$_DFFE_PP__Q_360``
   * - ``rz_l2_bank.u_walk_turn``
     - 694
     - 84
     - +1,472.0
     - +1,472.0
     - 0.0
     - ``u_turn_arb/priority_q_$_DFFE_PN1P__Q`` to ``owed_q_$_DFF_PN0__Q_11``

Timing fixes
------------

We fixed the paths that limited the slack after buffering, worst first. Each
fix keeps the unit's latency and its tests.

.. list-table::
   :header-rows: 1

   * - Unit
     - Run
     - Cells
     - Slack before buffering (ps)
     - Worst setup slack (ps)
     - Worst path after repair
   * - ``rz_l1``
     - before the fix
     - 210,887
     - -150,713.1
     - +0.4
     - ``u_issue/g_queue[3].u_normal/read_ptr_q`` to ``u_miss/sent_q``
   * - ``rz_l1``
     - after the fix
     - 208,320
     - -118,507.4
     - -1.1
     - ``u_miss/state_q`` to ``u_array/g_tag[3].u_tag_ram/memory_q[8]``
   * - ``rz_mem_port``
     - before the fix
     - 39,679
     - -6,014.5
     - 0.0
     - ``u_owt/valid_q`` to ``u_owt/tag_q[6]``
   * - ``rz_mem_port``
     - after the fix
     - 40,292
     - -8,777.4
     - +501.9
     - ``u_owt/valid_q`` to ``u_owt/tag_q[27]``

The L1 figures before the fix come from an earlier state of this flow, in
which Yosys's own memory passes mapped the small memories. In that run
``repair_design`` left a worst slack of -708.9 ps over 11,125 failing
endpoints, the worst of them a data bit of the issue stage's output
register, and ``repair_timing`` closed it to +0.4 ps in about 13 minutes.
After the fix, ``repair_design`` left -393.5 ps over 12,153 endpoints, the
worst now in the L1 tag RAM's flops (``u_array/g_tag[0].u_tag_ram``). The
``make synth`` run went past the 20-minute limit in ``repair_timing``,
because synthesis alone took 795 s on a machine with a load average of about
25, so the OpenROAD step was rerun by hand on the same netlist (375 s). It
ends at -1.1 ps, a miss that remains.

The slack before buffering moves by several nanoseconds between runs and
says little, because single gates drive hundreds of loads there.

L1 issue stage (``rz_l1_issue``)
   The bank arbiter's grant selected a queue head, the head's WCB and miss
   indices selected a 512-bit WCB line and a miss entry, and the result went
   into a 700-bit output register, all in one cycle. Before buffering, the
   endpoint with the worst slack was a data bit of that register. The pick
   (valid, bank, lane, kind and the two entry indices) is now registered
   instead, and the flit is read through the registered indices in the next
   cycle, which is the cycle it was sent in before. A picked WCB line is
   closed and waits for its ack, and the miss fields read there do not
   change while the request is out, so the flit is the same. The fence step
   and its order can change, so they are taken at the pick.

Outstanding-write table (``rz_mem_owt``)
   The lowest free slot of the 128-entry table was found with a loop, which
   maps to a chain of about 64 gates. It fed the tag, link and RAM writes of
   the new slot and left them with no slack after repair. The search is now a
   balanced tree of seven levels.

Open items
----------

Every unit except ``rz_l1`` meets 2.5 ns with this wire model, but several
have little room: the MSHR file (9 ps), the exec stage (12 ps), the response
queue (13 ps) and the detector (48 ps). The decide stage is combinational, so
its figure is a path from its ports to its ports and says nothing about the
stages around it. These should be looked at again once a placed run with
estimated wires exists.

``rz_l1`` misses by 1.1 ps after the issue-stage fix, on the path from the
miss table's state to the tag RAM's flops (``u_array/g_tag[3].u_tag_ram``),
which has not been worked on. The whole ``rz_l2_bank``
does not fit in Yosys in the memory we have, the logic in ``rz_l2_bank.sv``
itself and the small command arbiter ``u_cmd_arb`` are not timed. In the
crossbar, the send decode and the credit counters of ``rz_xbar_req_net`` and
``rz_xbar_rsp_net`` lie outside the two timed parts. No path is checked
across two units or two bank instances.

Note that ``repair_design`` builds long serial chains of slew buffers on
high-fanout nets, because all cells of the initial placement sit in one
cluster. Some worst paths run through ten such buffers, so a placed run
should do better on those nets and worse on long wires. Yosys also warns
about undriven read-mux wires in the L1's issue queues: their depth of 48 is
not a power of two, and those wires only serve addresses past the end, which
are tied to zero.
