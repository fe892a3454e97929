rtl/l2/rz_l2_pkg.sv
rtl/l2/rz_l2_atomic.sv
rtl/l2/rz_l2_tags.sv
rtl/l2/rz_l2_decide.sv
rtl/l2/rz_l2_retire.sv
rtl/l2/rz_l2_data.sv
rtl/l2/rz_l2_mshr.sv
rtl/l2/rz_l2_rsp_queue.sv
rtl/l2/rz_l2_wb_queue.sv
rtl/l2/rz_l2_rsp_port.sv
rtl/l2/rz_l2_req_input.sv
rtl/l2/rz_l2_tag_stage.sv
rtl/l2/rz_l2_row_stage.sv
rtl/l2/rz_l2_exec_stage.sv
rtl/l2/rz_l2_walk.sv
rtl/l2/rz_l2_walk_turn.sv
rtl/l2/rz_l2_bank.sv
