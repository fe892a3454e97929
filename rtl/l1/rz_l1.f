rtl/l1/rz_l1_pkg.sv
rtl/l1/rz_l1_array.sv
rtl/l1/rz_l1_wcb.sv
rtl/l1/rz_l1_miss.sv
rtl/l1/rz_l1_fill.sv
rtl/l1/rz_l1_drain.sv
rtl/l1/rz_l1_queue.sv
rtl/l1/rz_l1_issue.sv
rtl/l1/rz_l1_front.sv
rtl/l1/rz_l1_sequencer.sv
rtl/l1/rz_l1_respond.sv
rtl/l1/rz_l1.sv
