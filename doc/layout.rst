Layout and netlist simulation
=============================

We take single units through the stock OpenROAD flow on ASAP7, from RTL to a
routed and filled layout, at 400 MHz (a 2.5 ns clock). Each run is timed at
the slow corner (WC: SS, 0.63 V, 100 C) for setup and at the fast corner (BC:
FF, 0.77 V, 25 C) for hold, with parasitics extracted from the routed wires.
A run passes when every net is routed, the detailed router leaves no DRC
violation, the setup slack at WC is not negative and the hold slack at BC is
not negative.

Flow
----

``make pnr`` runs the flow in ``$FLOW_HOME`` up to ``finish`` once for each
run in ``PNR_RUNS`` (``rz_ctrl`` and ``rz_l2_walk_turn``), one after the
other, and then prints one line per run and fails if any run misses a
criterion. ``make pnr-<run>`` takes one run through the flow, and
``make pnr-report`` prints the lines of finished runs. Every run is driven
by the same two files:

- ``syn/pnr/config.mk`` sets the platform, the slang front end with
  ``SYNTH_ARGS = -noabc``, both corners (``CORNER = WC`` for synthesis,
  ``CORNERS = WC BC`` for timing), ``MACRO_PLACE_HALO = 2 2``,
  ``GDS_ALLOW_EMPTY = fake.*``, an empty ``ADDER_MAP_FILE`` and a 2,500 ps
  target for ABC. The unit, its
  top-level parameters, the utilization and the macro views come from make
  variables set by ``syn/pnr.mk``.
- ``syn/pnr/constraint.sdc`` sets the clock on ``clk_i`` (a virtual clock for
  a unit without one) and the port budget.

The sources are the files of ``rtl/rz_scc.f``, listed by
``syn/pnr/sources.sh``. Nothing of the flow is copied into the tree, and
each run works in ``build/pnr/<run>``, with the flow's output in
``flow.log``.

A run is configured with make variables named after it:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``PNR_UNIT_<run>``
     - the run name
     - top module
   * - ``PNR_PARAMS_<run>``
     - none
     - top-level parameters as name and value pairs
   * - ``PNR_UTILIZATION_<run>``
     - 40
     - core utilization in percent
   * - ``PNR_DENSITY_<run>``
     - 0.60
     - global placement density
   * - ``PNR_HIERARCHICAL_<run>``
     - 0
     - ``SYNTH_HIERARCHICAL`` of the flow
   * - ``PNR_MACRO_LEFS_<run>``, ``PNR_MACRO_LIBS_<run>``, ``PNR_MACRO_MODULES_<run>``
     - none
     - fakeram views and the RAM modules they replace
   * - ``PNR_CORES``
     - 3
     - threads of each flow step
   * - ``PNR_WRAP``
     - none
     - command put in front of each flow run, such as a memory cap

Port budget
-----------

Every data port gets separate minimum and maximum delays against the clock.
A unit that has an entry in ``syn/budget.tcl`` (``rz_ctrl``, ``rz_mem_port``,
``rz_l1``, ``rz_l2_bank`` and ``rz_xbar``) takes the budget that synthesis
uses, through ``rz_budget_apply``: the far side's share of the cycle as the
maximum delay, 30 ps as the minimum input delay and 0 ps as the minimum
output delay.

The bank's parts (``rz_l2_walk`` and the others) have no entry there, so
``syn/pnr/constraint.sdc`` gives them a rule of its own until they get one.
The maximum input and output delays are 30% of the cycle (750 ps), which
leaves 40% of the cycle for a path straight from an input to an output. For
hold, an input changes no sooner than 100 ps after the edge (minimum input
delay 100 ps) and an output must hold 50 ps past it (minimum output delay
-50 ps).

Setup sees 40 ps of clock uncertainty for jitter. Once the clock tree is
built its skew is in the timing, so no skew margin is added. Inputs are
driven by a ``BUFx2`` and outputs carry 2 fF.

Results
-------

After the flow, ``syn/pnr/signoff.tcl`` loads the final database and its
extracted parasitics and writes the worst setup and hold slack at each
corner and the number of signal nets with two or more pins and no wire to
``signoff.rpt``. ``syn/pnr_report.py`` reads that file, the flow's final
metrics (``6_report.json``) and the detailed router's violation report
(``5_route_drc.rpt``) into one line per run. A missing report, a missing
figure or a line it cannot parse fails the run.

Each run used ``PNR_CORES=3`` and ran alone in our tree. The first run of
``rz_ctrl`` was made before the shared budget existed and used the 30% rule
above for every port, with no clock uncertainty and no ABC delay target, and
so did the first run of ``rz_l2_walk_turn``. The machine was shared with other heavy jobs (a load
average of 25 to 33 on 8 cores during the second ``rz_ctrl`` run), so the
run times say little about the flow itself.

.. list-table::
   :header-rows: 1

   * - Run
     - Why this size
     - Port budget
     - Flow time
     - Router violations by iteration
   * - ``rz_ctrl``, first run
     - the control block at its default configuration, about 4,000 cells
     - 30% rule
     - 22 min
     - 1,230, 166, 78, 0
   * - ``rz_ctrl``
     - the same, with the shared budget
     - ``syn/budget.tcl``
     - 59 min
     - 1,091, 128, 72, 0
   * - ``rz_l2_walk_turn``, first run
     - the smallest part of the L2 bank at its default size, 700 cells
     - 30% rule
     - 14 min
     - 120, 0
   * - ``rz_l2_walk_turn``
     - the same, with the clock uncertainty and ABC target
     - 30% rule
     - 7 min
     - 120, 0

The lines printed by ``syn/pnr_report.py`` for these runs:

.. code-block:: text

   rz_ctrl: cells 4137 area 428.7 um2 utilization 49.1% WC setup 416.3 hold 5.7 BC setup 729.9 hold 36.2 ps drc 0 unrouted 0 PASS
   rz_ctrl: cells 4363 area 444.9 um2 utilization 51.0% WC setup 99.7 hold 2.5 BC setup 438.6 hold 9.4 ps drc 0 unrouted 0 PASS
   rz_l2_walk_turn: cells 699 area 79.4 um2 utilization 46.3% WC setup 634.5 hold 13.5 BC setup 835.1 hold 38.1 ps drc 0 unrouted 0 PASS
   rz_l2_walk_turn: cells 699 area 79.4 um2 utilization 46.3% WC setup 594.5 hold 13.5 BC setup 795.1 hold 38.1 ps drc 0 unrouted 0 PASS

The second line of each unit is what ``make pnr-report`` prints now, from
the current ``syn/pnr/config.mk`` and ``syn/pnr/constraint.sdc``.

The cell counts include the tap and tie cells but not the fill cells. Every
run meets every criterion. With the shared budget, the worst setup path of
``rz_ctrl`` at WC is the recovery check from ``rst_ni`` to a configuration
register, because the budget leaves the reset input only part of the cycle.
The other units were not laid out in the time we had, so their rows are
missing here: ``rz_l2_walk`` (5,800 cells), ``rz_l2_decide``,
``rz_l2_wb_queue`` and ``rz_mem_port`` (40,000 cells in synthesis, so it
would need a reduced size and fakeram views for its two RAMs over 4,096
bits, which ``syn/pnr/config.mk`` accepts through ``PNR_MACRO_*`` but which
we have not generated).

Netlist simulation
------------------

We simulate the synthesized netlist of the small build 2x1x64 (2 CUs, 1
bank, 64 detector entries) in two ways. ``make gls-reset`` starts the
netlist from unknown state in Icarus and checks that every control output
is known once reset has been applied. ``make gls-test`` runs one test of the
top-level testbench on the netlist in Verilator, against the reference
model. Neither target is part of CI.

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
   * - ``make gls-netlist``
     - synthesizes ``build/gls/2x1x64/netlist.v``
   * - ``make gls-reset``
     - reset check from X in Icarus with the platform's cell models
   * - ``make gls-reset-x``
     - the same check in a copy of the bench that forces ``irq_o`` to X,
       which must report the X
   * - ``make gls-test``
     - one test of ``dv/tb/tests.txt`` (``GLS_TEST``, by default
       ``latency``) on the netlist in Verilator
   * - ``make gls-ctrl-reset``
     - the reset check on the routed ``rz_ctrl`` of ``make pnr``

The simulator builds and the Icarus runs are put behind ``GLS_WRAP``, by
default a 12 GB cap (``syn/memcap.sh``) with the process marked as the
first one the kernel stops when the machine runs out of memory, so that a
netlist simulation does not take down a layout run.

Synthesis
~~~~~~~~~

``dv/gls/synth.sh`` synthesizes ``rz_gls_build``, a copy of the top with its
array ports packed so that the netlist's flat ports have a known bit order
(element *i* at ``[i*W +: W]``). ``dv/gls/rz_gls_scc.sv`` stands in for
``rz_scc`` in the testbench and connects the two. The whole build does not
fit in one Yosys run, so the netlist is built by parts, with the same parts,
libraries and ABC script as ``make synth`` (``syn/flow.sh``). Each part is
mapped in a Yosys run of its own, from its first instance, and the rest (the
glue) is flattened around the parts. The netlist holds no RTL.

.. list-table::
   :header-rows: 1

   * - Part
     - Instances
     - Cells
   * - ``rz_l2_data``
     - 1
     - 50,294
   * - ``rz_l1_miss``
     - 2
     - 47,492
   * - ``rz_l2_mshr``
     - 1
     - 47,370
   * - ``rz_l2_tags``
     - 1
     - 46,875
   * - ``rz_l1_wcb``
     - 2
     - 45,316
   * - ``rz_l1_array``
     - 2
     - 38,918
   * - ``rz_mem_port``
     - 1
     - 38,481
   * - ``rz_l2_rsp_queue``
     - 1
     - 36,920
   * - ``rz_l1_issue``
     - 2
     - 28,890
   * - ``rz_xbar``
     - 1
     - 27,469
   * - ``rz_scope_detector``
     - 1
     - 22,332
   * - ``rz_l2_exec_stage``
     - 1
     - 19,197
   * - ``rz_l1_front``
     - 2
     - 17,105
   * - ``rz_l2_wb_queue``
     - 1
     - 13,505
   * - ``rz_l2_tag_stage``
     - 1
     - 10,923
   * - ``rz_l2_row_stage``
     - 1
     - 10,110
   * - 10 smaller parts
     - 1 or 2
     - 7,729 down to 36
   * - glue
     - 1
     - 8,435

The whole netlist has 723,323 cells, each part counted once per instance
(``make gls-netlist``). Every part took under 100 s and 0.6 GB in Yosys
except the L1's write combining buffer (``rz_l1_wcb``), which took 34
minutes and 3.4 GB, most of it in ``opt_expr`` and ``opt_clean``. The L2 data array, write-retire
buffer included, took 90 s and 0.4 GB, so here it runs without the lock for
big runs unless ``GLS_BIG_LOCK`` names one.

Yosys warns that the read multiplexers of the L1 issue queues' FIFOs
(``u_normal`` and ``u_drain``) have undriven inputs. These are the rows past
the FIFO's depth, which ``memory_map`` leaves open for a depth that is not
a power of two, and ``setundef -zero`` ties them low. The RTL never reads
those rows.

RAM models
~~~~~~~~~~

Every RAM over 4,096 bits is a black box in the netlist, as in ``make
synth``, named ``rz_gls_ram_<n>`` (27 of them in this build). The models are
our own, in plain Verilog, in ``dv/gls/rz_gls_rams.v``:
``rz_gls_ram_sp_model`` behaves like ``rz_ram_sp`` and
``rz_gls_ram_1r1w_model`` like ``rz_ram_1r1w``. Both read through a
register, a write leaves the single-port RAM's read data unchanged, and a
read of the address being written in the same cycle returns the old
contents. ``dv/gls/synth.sh`` writes ``rams.v`` next to the netlist, with
one module per black box that sets the model's depth and width.

An access with an unknown strobe or address spoils what it could have
touched: a possible read makes the read data unknown, and a possible write
makes the addressed word unknown, or every word for an unknown address.
Without this, an unknown enable would look like an idle cycle in Icarus and
an X in reset could go unseen. Verilator has no X, so there the models
behave like the RTL.

Reset check
~~~~~~~~~~~

``dv/gls/rz_gls_reset_tb.sv`` runs in Icarus with the platform's cell
models (``*RVT*.v`` and ``empty.v`` of ``platforms/asap7/verilog/stdcell``,
``-gno-specify``). Every flop and RAM starts unknown. Reset is held for 8
cycles with every input idle and known, and on the last reset cycle and on
each of the 32 cycles after it the bench checks that these outputs are 0 or
1:

.. list-table::
   :header-rows: 1

   * - Output
     - Bits in 2x1x64
   * - ``cu_req_ready_o``, ``cu_rsp_valid_o``
     - 2 each
   * - AXI ``aw_valid``, ``w_valid``, ``b_ready``, ``ar_valid``, ``r_ready``
     - 1 each
   * - APB ``pready``, ``pslverr``
     - 1 each
   * - ``irq_o``
     - 1

It passes only with all 33 checks made and none failed. A check looks for
an X or Z through the XOR reduction of the outputs, because Icarus 13's
``$isunknown`` reports some known concatenations of nets as unknown.
``make gls-reset-x`` builds a copy of the bench with ``initial force irq =
1'bx`` and passes only when that copy reports the X. Icarus prints three
``sorry`` lines for ``ifnone`` paths in the flop models' specify blocks,
which ``-gno-specify`` leaves out anyway.

Test on the netlist
~~~~~~~~~~~~~~~~~~~

The netlist is too large for one Verilator run under 12 GB. An earlier
build of 382,776 cells with the platform's cell models was killed at its
8 GB cap. With the cells as Yosys writes them from their Liberty functions
(``cell_functions.v``, made by ``dv/gls/synth.sh``), Verilator's lint of
the 50,294-cell data array alone took 180 s and 1.5 GB, about 30 kB per
cell, which puts the whole netlist well over 12 GB. A netlist flattened by
Yosys is larger still: the data array alone flattened to 476,734
assignments, in 255 s and 1.5 GB.

So ``make gls-test`` builds each part as a library of its own
(``--lib-create``, the mechanism behind ``--hierarchical``), two at a
time, and then builds the testbench around the glue and the parts'
wrappers, with ``rz_tb_top`` unchanged. A part's library took at most
1.5 GB. The MSHR monitor of ``rz_tb_miss_mon.sv`` binds to the wrapper of
``rz_l2_mshr``, while the bank monitor has no ``rz_l2_bank`` to bind to in
the netlist, so its checks do not run on the netlist.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - ``make gls-test`` (``latency``)
     - passes. The reference model checked 16 loads (1,024 bytes) with no
       violation, and the L1 miss that hits in the L2 took 16 cycles, as in
       the RTL. The test ran 3,116 cycles in 58 s (about 54 cycles per
       second).
   * - ``make gls-test GLS_TEST=rand_small_s1``
     - passes, run on the same build. The reference model checked 1,725
       requests, 566 loads and 551 atomics with no violation, and the memory
       check at the end passed. The test ran 36,488 cycles in 932 s.
   * - ``make gls-reset``
     - passes: all 33 checks made, every output 0 or 1 from the last reset
       cycle on. An earlier run with ``$isunknown`` for the check failed
       every check on outputs that it printed as 0 or 1, which is the
       Icarus fault above.
   * - ``make gls-reset-x``
     - not finished. Both its runs were stopped by the kernel in the
       compile, at 8.3 and 6.0 GB, when the machine ran out of memory, so
       the check has not yet been shown to fail on an X in this netlist.

Icarus needs 8.5 GB for this netlist at its peak, in the compile, and the
passing run took 531 s for the compile and the run. Three other runs
of ``make gls-reset`` were stopped by the kernel at 8.5, 4.1 and 4.7 GB,
when the shared machine ran out of memory, so a run must wait for 9 GB to be
free.

``make gls-test`` took 36 minutes with ``VERILATOR_OPT=-O0``, on a machine
shared with other jobs. The 26 part libraries took up to 336 s and 1.5 GB
each, and the testbench build 187 s and 0.7 GB in Verilator before its C++
compile. The library of ``rz_l2_data`` in that run came from an earlier
build of the same sources at ``-O1``.

As a smaller check of the same kind, ``make gls-ctrl-reset`` runs the reset
check in Icarus on the routed netlist of ``rz_ctrl`` from ``make pnr``
(``6_final.v``), from unknown state, with every output checked, not only the
handshakes. It passes on both layouts of ``rz_ctrl`` (33 checks each). With
reset held high from the start, the same testbench reports unknown
``irq_o``, ``l1_inval_req_o`` and configuration outputs on every cycle, so
the check does see unknown values. That bench still checks with
``$isunknown``. In the cases we tried, the Icarus fault only made known
values look unknown, and the bench has not been run again since.
