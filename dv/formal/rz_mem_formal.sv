// Formal harness of rz_mem_port: two banks and an AXI slave
module rz_mem_formal
  import rz_pkg::*;
#(
    parameter int unsigned NumPortBanks = 2,
    parameter int unsigned WbqDepth = 2,
    parameter int unsigned UsedMshrs = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       [NumPortBanks-1:0] rd_valid_i,
    input rz_mem_rd_t                    rd_i        [NumPortBanks],
    input logic       [NumPortBanks-1:0] wb_valid_i,
    input rz_mem_wb_t                    wb_i        [NumPortBanks],
    input rz_axi_rsp_t                   axi_rsp_i
);

  localparam rz_cfg_t Cfg = '{
      num_cu: RzDefaultCfg.num_cu,
      num_banks: NumPortBanks,
      det_entries: RzDefaultCfg.det_entries,
      sync_slots: RzDefaultCfg.sync_slots,
      xbar_depth: RzDefaultCfg.xbar_depth,
      wbq_depth: WbqDepth,
      addr_w: RzDefaultCfg.addr_w
  };
  localparam int unsigned NumIds = 1 << AxiIdW;

  logic         [NumPortBanks-1:0] rd_ready;
  logic         [NumPortBanks-1:0] fill_valid;
  rz_mem_fill_t                    fill        [NumPortBanks];
  logic         [NumPortBanks-1:0] unused_wb_ready;
  logic         [NumPortBanks-1:0] unused_drain_done;
  rz_axi_req_t                     axi_req;
  logic                            unused_rd_err_valid;
  logic         [       AddrW-1:0] unused_rd_err_addr;
  logic                            unused_wr_err_valid;
  logic         [       AddrW-1:0] unused_wr_err_addr;

  rz_mem_port #(
      .Cfg         (Cfg),
      .NumPortBanks(NumPortBanks)
  ) u_port (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_valid_i    (rd_valid_i),
      .rd_ready_o    (rd_ready),
      .rd_i          (rd_i),
      .fill_valid_o  (fill_valid),
      .fill_o        (fill),
      .wb_valid_i    (wb_valid_i),
      .wb_ready_o    (unused_wb_ready),
      .wb_i          (wb_i),
      .drain_req_i   ('0),
      .drain_done_o  (unused_drain_done),
      .axi_req_o     (axi_req),
      .axi_rsp_i     (axi_rsp_i),
      .rd_err_valid_o(unused_rd_err_valid),
      .rd_err_addr_o (unused_rd_err_addr),
      .wr_err_valid_o(unused_wr_err_valid),
      .wr_err_addr_o (unused_wr_err_addr)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb assume (rst_ni == !first_q);

  // MSHRs with a read out, AXI reads and their beats, and writes owed a B
  logic [UsedMshrs-1:0] busy_q[NumPortBanks];
  logic [NumIds-1:0]    reading_q;
  logic [NumIds-1:0]    second_q;
  logic [7:0]           b_owed_q[NumPortBanks];
  logic                 aw_bank_q[WbqDepth+1];
  logic [$clog2(WbqDepth+2)-1:0] aw_count_q;
  logic                 r_fire;
  logic                 b_fire;
  logic                 aw_fire;
  logic                 w_last_fire;

  assign r_fire = axi_rsp_i.r_valid && axi_req.r_ready;
  assign b_fire = axi_rsp_i.b_valid && axi_req.b_ready;
  assign aw_fire = axi_req.aw_valid && axi_rsp_i.aw_ready;
  assign w_last_fire = axi_req.w_valid && axi_rsp_i.w_ready && axi_req.w.last;

  // Banks of the AWs whose last W beat has not gone
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      for (int unsigned i = 0; i <= WbqDepth; i++) aw_bank_q[i] <= 1'b0;
    end else begin
      if (w_last_fire) begin
        for (int unsigned i = 0; i < WbqDepth; i++) aw_bank_q[i] <= aw_bank_q[i+1];
      end
      if (aw_fire) aw_bank_q[32'(aw_count_q)-32'(w_last_fire)] <= axi_req.aw.id[AxiIdW-1];
      aw_count_q <= aw_count_q + ($clog2(WbqDepth + 2))'(aw_fire) -
          ($clog2(WbqDepth + 2))'(w_last_fire);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= '0;
      second_q  <= '0;
      for (int unsigned b = 0; b < NumPortBanks; b++) begin
        busy_q[b]   <= '0;
        b_owed_q[b] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NumPortBanks; b++) begin
        if (fill_valid[b] && fill[b].last) busy_q[b][fill[b].mshr] <= 1'b0;
        if (rd_valid_i[b] && rd_ready[b]) busy_q[b][rd_i[b].mshr] <= 1'b1;
        b_owed_q[b] <= b_owed_q[b] +
            8'(w_last_fire && (32'(aw_bank_q[0]) == b)) -
            8'(b_fire && (32'(axi_rsp_i.b.id[AxiIdW-1]) == b));
      end
      if (r_fire) begin
        second_q[axi_rsp_i.r.id] <= !axi_rsp_i.r.last;
        if (axi_rsp_i.r.last) reading_q[axi_rsp_i.r.id] <= 1'b0;
      end
      if (axi_req.ar_valid && axi_rsp_i.ar_ready) reading_q[axi_req.ar.id] <= 1'b1;
    end
  end

  // Banks read through their first MSHRs, one read each
  for (genvar b = 0; b < NumPortBanks; b++) begin : g_bank_env
    always_comb begin
      if (rd_valid_i[b]) assume ((32'(rd_i[b].mshr) < UsedMshrs) && !busy_q[b][rd_i[b].mshr]);
    end
  end

  // Read beats only for reads sent, the second one last, and a B only for a
  // write whose data went out
  always_comb begin
    if (axi_rsp_i.r_valid) begin
      assume (reading_q[axi_rsp_i.r.id]);
      assume (axi_rsp_i.r.last == second_q[axi_rsp_i.r.id]);
    end
    if (axi_rsp_i.b_valid) begin
      assume (axi_rsp_i.b.id[MshrIdW-1:0] == '0);
      assume (b_owed_q[axi_rsp_i.b.id[AxiIdW-1]] != '0);
    end
  end

endmodule
