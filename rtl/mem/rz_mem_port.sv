// AXI4 memory port shared by up to two L2 banks. Each bank's reads and
// write-backs first land in two-entry input buffers behind flop readies. Reads
// go out on one ID per MSHR and their beats are steered back by ID, so they
// complete in any order. Write-backs pass through an in-order queue and then
// wait in the outstanding-write table until B, and a read of a line is held
// while a write-back of that line is in an input buffer, the queue or the
// table.
module rz_mem_port
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter int unsigned NumPortBanks = 2,
    parameter type axi_req_t = rz_axi_req_t,
    parameter type axi_rsp_t = rz_axi_rsp_t,
    parameter type mem_rd_t = rz_mem_rd_t,
    parameter type mem_fill_t = rz_mem_fill_t,
    parameter type mem_wb_t = rz_mem_wb_t
) (
    input logic clk_i,
    // Assertions read rst_ni, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Bank side
    input  logic      [NumPortBanks-1:0] rd_valid_i,
    output logic      [NumPortBanks-1:0] rd_ready_o,
    input  mem_rd_t                      rd_i        [NumPortBanks],
    output logic      [NumPortBanks-1:0] fill_valid_o,
    output mem_fill_t                    fill_o      [NumPortBanks],
    input  logic      [NumPortBanks-1:0] wb_valid_i,
    output logic      [NumPortBanks-1:0] wb_ready_o,
    input  mem_wb_t                      wb_i        [NumPortBanks],
    input  logic      [NumPortBanks-1:0] drain_req_i,
    output logic      [NumPortBanks-1:0] drain_done_o,

    // AXI4 master
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // Error report
    output logic             rd_err_valid_o,
    output logic [AddrW-1:0] rd_err_addr_o,
    output logic             wr_err_valid_o,
    output logic [AddrW-1:0] wr_err_addr_o
);

  localparam int unsigned OwtDepth = 128;
  localparam int unsigned NumPark = 4;
  localparam int unsigned BankSelW = rz_clog2(NumPortBanks);
  localparam int unsigned NumIds = 1 << AxiIdW;

  // We compare only the low 24 line-address bits against the write table, so
  // the table stays in flops. Two lines 1 GiB apart can hold a read for a
  // write that is not its own, which costs time but never order.
  localparam int unsigned HazardTagW = 24;

  localparam logic [7:0] BurstLen = 8'd1;
  localparam logic [2:0] BurstSize = 3'd5;
  localparam logic [3:0] AxCache = 4'b0011;

  logic                         enable_q;

  // Input buffers
  logic    [  NumPortBanks-1:0] rd_head_valid;
  logic    [  NumPortBanks-1:0] rd_pop;
  mem_rd_t                      rd_head       [  NumPortBanks];
  logic    [  NumPortBanks-1:0] wb_head_valid;
  logic    [  NumPortBanks-1:0] wb_pop;
  mem_wb_t                      wb_head       [  NumPortBanks];
  logic    [               1:0] wb_held_valid [  NumPortBanks];
  mem_wb_t                      wb_held       [  NumPortBanks] [2];
  logic    [               1:0] wb_held_count [  NumPortBanks];
  logic    [2*NumPortBanks-1:0] held_valid;
  logic    [    HazardTagW-1:0] held_tag      [2*NumPortBanks];

  // Read path
  logic                         ar_valid;
  logic    [        AxiIdW-1:0] ar_id;
  logic    [     LineAddrW-1:0] ar_line;
  logic    [    HazardTagW-1:0] lookup_tag;
  logic    [      OwtDepth-1:0] lookup_match;
  logic    [      OwtDepth-1:0] slot_valid;

  // Write path
  logic                         alloc_valid;
  logic                         alloc_ready;
  logic    [      BankSelW-1:0] alloc_bank;
  logic    [     LineAddrW-1:0] alloc_line;
  logic                         aw_valid;
  logic    [      BankSelW-1:0] aw_bank;
  logic    [     LineAddrW-1:0] aw_line;
  logic                         w_valid;
  logic    [         BeatW-1:0] w_data;
  logic    [       BeatW/8-1:0] w_strb;
  logic                         w_last;
  logic                         b_fire;
  logic    [      BankSelW-1:0] b_bank;
  logic                         b_err;

  // AXI response readies stay low until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) enable_q <= 1'b0;
    else enable_q <= 1'b1;
  end

  // Input buffers
  for (genvar bank = 0; bank < NumPortBanks; bank++) begin : g_bank
    // The read buffer's entries and count are not needed.
    /* verilator lint_off PINCONNECTEMPTY */
    rz_mem_in_buf #(
        .data_t(mem_rd_t)
    ) u_rd_buf (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (rd_valid_i[bank]),
        .ready_o      (rd_ready_o[bank]),
        .data_i       (rd_i[bank]),
        .head_valid_o (rd_head_valid[bank]),
        .head_o       (rd_head[bank]),
        .pop_i        (rd_pop[bank]),
        .entry_valid_o(),
        .entry_o      (),
        .count_next_o ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    rz_mem_in_buf #(
        .data_t(mem_wb_t)
    ) u_wb_buf (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .valid_i      (wb_valid_i[bank]),
        .ready_o      (wb_ready_o[bank]),
        .data_i       (wb_i[bank]),
        .head_valid_o (wb_head_valid[bank]),
        .head_o       (wb_head[bank]),
        .pop_i        (wb_pop[bank]),
        .entry_valid_o(wb_held_valid[bank]),
        .entry_o      (wb_held[bank]),
        .count_next_o (wb_held_count[bank])
    );

    for (genvar entry = 0; entry < 2; entry++) begin : g_held
      assign held_valid[2*bank+entry] = wb_held_valid[bank][entry];
      assign held_tag[2*bank+entry]   = wb_held[bank][entry].line[HazardTagW-1:0];
    end
  end

  // Reads
  rz_mem_rd #(
      .NumPortBanks(NumPortBanks),
      .OwtDepth    (OwtDepth),
      .HazardTagW  (HazardTagW),
      .NumPark     (NumPark),
      .mem_rd_t    (mem_rd_t),
      .mem_fill_t  (mem_fill_t)
  ) u_rd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .enable_i      (enable_q),
      .head_valid_i  (rd_head_valid),
      .pop_o         (rd_pop),
      .head_i        (rd_head),
      .held_valid_i  (held_valid),
      .held_tag_i    (held_tag),
      .fill_valid_o  (fill_valid_o),
      .fill_o        (fill_o),
      .lookup_tag_o  (lookup_tag),
      .lookup_match_i(lookup_match),
      .slot_valid_i  (slot_valid),
      .ar_valid_o    (ar_valid),
      .ar_ready_i    (axi_rsp_i.ar_ready),
      .ar_id_o       (ar_id),
      .ar_line_o     (ar_line),
      .r_valid_i     (axi_rsp_i.r_valid),
      .r_id_i        (axi_rsp_i.r.id),
      .r_data_i      (axi_rsp_i.r.data),
      .r_resp_i      (axi_rsp_i.r.resp),
      .r_last_i      (axi_rsp_i.r.last),
      .err_valid_o   (rd_err_valid_o),
      .err_addr_o    (rd_err_addr_o)
  );

  // Write-back queue
  rz_mem_wbq #(
      .NumPortBanks(NumPortBanks),
      .Depth       (Cfg.wbq_depth),
      .mem_wb_t    (mem_wb_t)
  ) u_wbq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (wb_head_valid),
      .pop_o        (wb_pop),
      .head_i       (wb_head),
      .alloc_valid_o(alloc_valid),
      .alloc_ready_i(alloc_ready),
      .alloc_bank_o (alloc_bank),
      .alloc_line_o (alloc_line),
      .aw_valid_o   (aw_valid),
      .aw_ready_i   (axi_rsp_i.aw_ready),
      .aw_bank_o    (aw_bank),
      .aw_line_o    (aw_line),
      .w_valid_o    (w_valid),
      .w_ready_i    (axi_rsp_i.w_ready),
      .w_data_o     (w_data),
      .w_strb_o     (w_strb),
      .w_last_o     (w_last)
  );

  // Outstanding writes
  assign b_fire = axi_rsp_i.b_valid && enable_q;
  assign b_err  = (axi_rsp_i.b.resp == AxiRespSlverr) || (axi_rsp_i.b.resp == AxiRespDecerr);

  if (NumPortBanks > 1) begin : g_b_bank
    assign b_bank = axi_rsp_i.b.id[AxiIdW-1];
  end else begin : g_b_single
    assign b_bank = '0;
  end

  rz_mem_owt #(
      .NumPortBanks(NumPortBanks),
      .Depth       (OwtDepth),
      .HazardTagW  (HazardTagW)
  ) u_owt (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid),
      .alloc_ready_o (alloc_ready),
      .alloc_bank_i  (alloc_bank),
      .alloc_line_i  (alloc_line),
      .resp_valid_i  (b_fire),
      .resp_bank_i   (b_bank),
      .resp_err_i    (b_err),
      .lookup_tag_i  (lookup_tag),
      .lookup_match_o(lookup_match),
      .slot_valid_o  (slot_valid),
      .drain_req_i   (drain_req_i),
      .held_count_i  (wb_held_count),
      .drain_done_o  (drain_done_o),
      .err_valid_o   (wr_err_valid_o),
      .err_addr_o    (wr_err_addr_o)
  );

  // AXI request
  always_comb begin
    axi_req_o = '0;

    axi_req_o.ar.id = ar_id;
    axi_req_o.ar.addr = {ar_line, OffsetW'(0)};
    axi_req_o.ar.len = BurstLen;
    axi_req_o.ar.size = BurstSize;
    axi_req_o.ar.burst = AxiBurstIncr;
    axi_req_o.ar.cache = AxCache;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready = enable_q;

    axi_req_o.aw.id = AxiIdW'({aw_bank, MshrIdW'(0)});
    axi_req_o.aw.addr = {aw_line, OffsetW'(0)};
    axi_req_o.aw.len = BurstLen;
    axi_req_o.aw.size = BurstSize;
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.aw.cache = AxCache;
    axi_req_o.aw_valid = aw_valid;

    axi_req_o.w.data = w_data;
    axi_req_o.w.strb = w_strb;
    axi_req_o.w.last = w_last;
    axi_req_o.w_valid = w_valid;
    axi_req_o.b_ready = enable_q;
  end

`ifndef SYNTHESIS
  // Protocol bookkeeping
  logic                     ar_fire;
  logic                     aw_fire;
  logic                     w_fire;
  logic                     r_fire;
  logic        [NumIds-1:0] read_outstanding_q;
  logic        [NumIds-1:0] read_beat_q;
  int unsigned              aw_ahead_q;
  int unsigned              w_beat_q;
  int unsigned              b_owed_q;

  assign ar_fire = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire  = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign r_fire  = axi_rsp_i.r_valid && axi_req_o.r_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_outstanding_q <= '0;
      read_beat_q <= '0;
      aw_ahead_q <= 0;
      w_beat_q <= 0;
      b_owed_q <= 0;
    end else begin
      if (r_fire) begin
        read_beat_q[axi_rsp_i.r.id] <= !axi_rsp_i.r.last;
        if (axi_rsp_i.r.last) read_outstanding_q[axi_rsp_i.r.id] <= 1'b0;
      end
      if (ar_fire) read_outstanding_q[axi_req_o.ar.id] <= 1'b1;
      aw_ahead_q <= aw_ahead_q + 32'(aw_fire) - 32'(w_fire && axi_req_o.w.last);
      if (w_fire) w_beat_q <= axi_req_o.w.last ? 0 : w_beat_q + 1;
      b_owed_q <= b_owed_q + 32'(w_fire && axi_req_o.w.last) - 32'(b_fire);
    end
  end

  // Valid held until ready, payload stable
  ar_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready
      |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));
  aw_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready
      |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));
  w_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_rsp_i.w_ready
      |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));

  // Bursts
  ar_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid |-> (axi_req_o.ar.len == BurstLen) && (axi_req_o.ar.size == BurstSize)
      && (axi_req_o.ar.addr[OffsetW-1:0] == '0));
  aw_burst_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid |-> (axi_req_o.aw.len == BurstLen) && (axi_req_o.aw.size == BurstSize)
      && (axi_req_o.aw.addr[OffsetW-1:0] == '0) && (axi_req_o.aw.id[MshrIdW-1:0] == '0));
  w_after_aw_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid |-> (aw_ahead_q != 0));
  w_last_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid |-> (axi_req_o.w.last == (w_beat_q == 1)));

  // IDs and responses
  ar_id_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire |-> !read_outstanding_q[axi_req_o.ar.id]);
  r_id_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> read_outstanding_q[axi_rsp_i.r.id]);
  r_last_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_fire |-> (axi_rsp_i.r.last == read_beat_q[axi_rsp_i.r.id]));
  b_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> (b_owed_q != 0));

  // Quiet in reset
  reset_quiet_a :
  assert property (@(posedge clk_i) !rst_ni |-> !axi_req_o.ar_valid && !axi_req_o.aw_valid
      && !axi_req_o.w_valid && !axi_req_o.r_ready && !axi_req_o.b_ready && (rd_ready_o == '0)
      && (wb_ready_o == '0) && (fill_valid_o == '0) && (drain_done_o == '0)
      && !rd_err_valid_o && !wr_err_valid_o);
`endif

  if (NumPortBanks != 1 && NumPortBanks != 2) begin : g_bad_banks
    $error("rz_mem_port serves one or two banks");
  end

endmodule
