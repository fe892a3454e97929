// L1 data RAM port, stage 2 and the CU response
// Stage 1 reads the data RAM for hits and replays and writes it for fills.
// A store hit reads in stage 1 and writes the merged line back in stage 2,
// which is why the front end leaves the slot behind a store empty. Every
// CU response leaves from stage 2, so there is never more than one a cycle.
module rz_l1_respond
  import rz_pkg::*;
  import rz_l1_pkg::*;
#(
    parameter type cu_rsp_t = rz_cu_rsp_t
) (
    input  logic             clk_i,
    input  logic             rst_ni,

    // Stage 1
    input  logic             s1_valid_i,
    // Stage 1 travels as one struct, and each unit reads its own fields.
    /* verilator lint_off UNUSEDSIGNAL */
    input  stage_t           s1_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [LineW-1:0] s1_data_i,
    input  logic [LineW-1:0] fill_data_i,
    input  logic             array_hit_i,
    input  logic [WayW-1:0]  array_hit_way_i,
    input  logic             no_install_i,
    input  logic [WayW-1:0]  fill_way_i,

    // Data RAM
    output logic             data_req_o,
    output logic             data_write_o,
    output logic [SetW-1:0]  data_set_o,
    output logic [WayW-1:0]  data_way_o,
    output logic [LineW-1:0] data_wdata_o,
    input  logic [LineW-1:0] data_rdata_i,

    // Array updates
    input  logic             inval_req_i,
    output logic             flash_o,
    output logic             install_o,

    // CU response
    output logic             cu_rsp_valid_o,
    output cu_rsp_t          cu_rsp_o
);

  // Stage-1 decode
  logic [SetW-1:0]  s1_set;
  logic [LineW-1:0] s1_line_data;
  logic             s1_load_hit;
  logic             s1_store;
  logic             s1_fence;
  logic             s1_fence_answer;
  logic             s1_install;
  logic             s1_replay;
  logic             s1_respond;
  logic             s1_store_write;

  assign s1_set = s1_i.addr[OffsetW+:SetW];
  assign s1_line_data = s1_i.from_fill ? fill_data_i : s1_data_i;
  assign s1_load_hit = s1_valid_i && (s1_i.op == OP_LOAD) && array_hit_i;
  assign s1_store = s1_valid_i && (s1_i.op == OP_STORE);
  assign s1_fence = s1_valid_i && (s1_i.op == OP_FENCE);
  assign s1_fence_answer = s1_fence && (s1_i.order == RZ_ORD_RELAXED);
  assign s1_install = s1_valid_i && (s1_i.op == OP_INSTALL);
  assign s1_replay = s1_valid_i && (s1_i.op == OP_REPLAY);
  assign s1_respond = s1_valid_i && (s1_i.op == OP_RESPOND);
  assign s1_store_write = s1_store && array_hit_i;

  // Stage-2 registers
  logic                 s2_valid_q;
  logic                 s2_respond_q;
  logic                 s2_use_ram_q;
  logic                 s2_zero_q;
  logic                 s2_store_write_q;
  logic [TagW-1:0]      s2_tag_q;
  logic                 s2_err_q;
  logic                 s2_flash_q;
  logic [SetW-1:0]      s2_set_q;
  logic [WayW-1:0]      s2_way_q;
  logic [LineBytes-1:0] s2_mask_q;
  logic [LineW-1:0]     s2_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q       <= 1'b0;
      s2_respond_q     <= 1'b0;
      s2_use_ram_q     <= 1'b0;
      s2_zero_q        <= 1'b0;
      s2_store_write_q <= 1'b0;
      s2_tag_q         <= '0;
      s2_err_q         <= 1'b0;
      s2_flash_q       <= 1'b0;
      s2_set_q         <= '0;
      s2_way_q         <= '0;
      s2_mask_q        <= '0;
    end else begin
      s2_valid_q       <= s1_valid_i;
      s2_respond_q     <= s1_load_hit || s1_store || s1_fence_answer || s1_install || s1_replay ||
          s1_respond;
      s2_use_ram_q     <= s1_load_hit || s1_replay;
      s2_zero_q        <= s1_store || s1_fence;
      s2_store_write_q <= s1_store_write;
      s2_tag_q         <= s1_i.tag;
      s2_err_q         <= s1_i.err;
      s2_flash_q       <= s1_respond && s1_i.flash;
      s2_set_q         <= s1_set;
      s2_way_q         <= array_hit_way_i;
      s2_mask_q        <= s1_i.mask;
    end
  end

  // Atomics answer with their word only
  always_ff @(posedge clk_i) begin
    if (s1_valid_i) begin
      if (s1_i.word) s2_data_q <= LineW'(s1_line_data[WordW-1:0]);
      else s2_data_q <= s1_line_data;
    end
  end

  // Data RAM port
  logic [LineW-1:0] merged_line;

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < LineBytes; byte_idx++) begin
      merged_line[8*byte_idx+:8] = s2_mask_q[byte_idx] ? s2_data_q[8*byte_idx+:8] :
          data_rdata_i[8*byte_idx+:8];
    end
  end

  always_comb begin
    data_req_o = 1'b0;
    data_write_o = 1'b0;
    data_set_o = s1_set;
    data_way_o = s1_i.way;
    data_wdata_o = s1_line_data;
    if (s2_valid_q && s2_store_write_q) begin
      data_req_o = 1'b1;
      data_write_o = 1'b1;
      data_set_o = s2_set_q;
      data_way_o = s2_way_q;
      data_wdata_o = merged_line;
    end else if (s1_load_hit || s1_store_write) begin
      data_req_o = 1'b1;
      data_way_o = array_hit_way_i;
    end else if (s1_replay) begin
      data_req_o = 1'b1;
    end else if (s1_install && !s1_i.err) begin
      data_req_o = 1'b1;
      data_write_o = 1'b1;
      data_way_o = fill_way_i;
    end
  end

  // Flash invalidate and install
  assign flash_o = inval_req_i || (s2_valid_q && s2_flash_q);
  assign install_o = s1_install && !s1_i.err && !no_install_i && !flash_o;

  // CU response
  always_comb begin
    cu_rsp_o = '0;
    cu_rsp_o.tag = s2_tag_q;
    cu_rsp_o.err = s2_err_q;
    if (s2_use_ram_q) cu_rsp_o.data = data_rdata_i;
    else if (!s2_zero_q) cu_rsp_o.data = s2_data_q;
  end

  assign cu_rsp_valid_o = s2_valid_q && s2_respond_q;

`ifndef SYNTHESIS
  data_port_free_after_store_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && s2_store_write_q |-> !s1_valid_i);
  response_low_in_reset_a :
  assert property (@(posedge clk_i) !rst_ni |-> !cu_rsp_valid_o);
`endif

endmodule
