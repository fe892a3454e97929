Synthesis and timing
====================

The design targets 400 MHz (a 2.5 ns clock) on ASAP7 at the slow corner (SS,
0.63 V, 100 C) with the RVT cells. ``make synth`` synthesizes each unit on its
own with Yosys and the slang front end, then buffers, sizes and times it with
OpenROAD. The whole design is too large to take in one piece, and so is the
crossbar at 16 CUs and 8 banks (about 1.8 million cells), so the crossbar is
timed as one bank column (``rz_xbar_req_bank``) and one CU row
(``rz_xbar_rsp_cu``). Every unit is built at the default configuration of 16
CUs and 8 banks.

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
   setup and hold) and no area. This covers ``rz_ram_sp``, ``rz_ram_1r1w``
   and the L2 data RAM ``rz_l2_data_ram``. The ASAP7 fakeram has no byte
   write mask, so the data RAM's mask pins borrow the same timing.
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
