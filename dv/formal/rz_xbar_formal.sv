// Formal harness of rz_xbar: legal CUs and banks around the crossbar
module rz_xbar_formal
  import rz_pkg::*;
#(
    parameter int unsigned NumCu = 2,
    parameter int unsigned NumBanks = 2,
    parameter int unsigned XbarDepth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [   NumCu-1:0] cu_req_valid_i,
    input rz_xreq_t                cu_req_i         [   NumCu],
    input logic     [NumBanks-1:0] cu_req_banks_i   [   NumCu],
    input rz_lane_e                cu_req_lane_i    [   NumCu],
    input logic     [NumBanks-1:0] bank_req_ready_i,
    input logic     [NumBanks-1:0] bank_done_valid_i,
    input logic     [   CuIdW-1:0] bank_done_cu_i   [NumBanks],
    input rz_lane_e                bank_done_lane_i [NumBanks],
    input logic     [NumBanks-1:0] bank_done_retry_i,
    input logic     [NumBanks-1:0] bank_rsp_valid_i,
    input rz_xrsp_t                bank_rsp_i       [NumBanks],
    input logic     [   CuIdW-1:0] bank_rsp_cu_i    [NumBanks],
    input rz_lane_e                bank_rsp_lane_i  [NumBanks]
);

  localparam rz_cfg_t Cfg = '{
      num_cu: NumCu,
      num_banks: NumBanks,
      det_entries: RzDefaultCfg.det_entries,
      sync_slots: RzDefaultCfg.sync_slots,
      xbar_depth: XbarDepth,
      wbq_depth: RzDefaultCfg.wbq_depth,
      addr_w: RzDefaultCfg.addr_w
  };

  logic     [NumBanks-1:0] cu_req_credit_normal    [   NumCu];
  logic     [NumBanks-1:0] cu_req_credit_reserved  [   NumCu];
  logic     [NumBanks-1:0] bank_req_valid;
  rz_xreq_t                bank_req                [NumBanks];
  rz_lane_e                bank_req_lane           [NumBanks];
  logic     [   NumCu-1:0] bank_rsp_credit_normal  [NumBanks];
  logic     [   NumCu-1:0] bank_rsp_credit_reserved[NumBanks];
  logic     [   NumCu-1:0] cu_rsp_valid;
  rz_xrsp_t                cu_rsp                  [   NumCu];

  rz_xbar #(
      .Cfg(Cfg)
  ) u_xbar (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .cu_req_valid_i            (cu_req_valid_i),
      .cu_req_i                  (cu_req_i),
      .cu_req_banks_i            (cu_req_banks_i),
      .cu_req_lane_i             (cu_req_lane_i),
      .cu_req_credit_normal_o    (cu_req_credit_normal),
      .cu_req_credit_reserved_o  (cu_req_credit_reserved),
      .bank_req_valid_o          (bank_req_valid),
      .bank_req_ready_i          (bank_req_ready_i),
      .bank_req_o                (bank_req),
      .bank_req_lane_o           (bank_req_lane),
      .bank_done_valid_i         (bank_done_valid_i),
      .bank_done_cu_i            (bank_done_cu_i),
      .bank_done_lane_i          (bank_done_lane_i),
      .bank_done_retry_i         (bank_done_retry_i),
      .bank_rsp_valid_i          (bank_rsp_valid_i),
      .bank_rsp_i                (bank_rsp_i),
      .bank_rsp_cu_i             (bank_rsp_cu_i),
      .bank_rsp_lane_i           (bank_rsp_lane_i),
      .bank_rsp_credit_normal_o  (bank_rsp_credit_normal),
      .bank_rsp_credit_reserved_o(bank_rsp_credit_reserved),
      .cu_rsp_valid_o            (cu_rsp_valid),
      .cu_rsp_o                  (cu_rsp)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb assume (rst_ni == !first_q);

  // Flits the bank holds between taking them and its done
  logic [NumLanes-1:0] held_q[NumBanks][NumCu];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        for (int unsigned c = 0; c < NumCu; c++) held_q[b][c] <= '0;
      end
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        if (bank_done_valid_i[b]) held_q[b][bank_done_cu_i[b]][bank_done_lane_i[b]] <= 1'b0;
        if (bank_req_valid[b] && bank_req_ready_i[b]) begin
          held_q[b][bank_req[b].cu][bank_req_lane[b]] <= 1'b1;
        end
      end
    end
  end

  // Credit counters of the senders. A pulse may be spent in the cycle it
  // arrives, which no L1 or bank does, so every sender that registers its
  // pulses first is covered too. A fence sent to several banks spends one
  // credit at each of them.
  for (genvar c = 0; c < NumCu; c++) begin : g_counter_cu
    for (genvar b = 0; b < NumBanks; b++) begin : g_counter_bank
      for (genvar l = 0; l < NumLanes; l++) begin : g_counter_lane
        localparam bit Reserved = (l == int'(RZ_LANE_RESERVED));
        localparam int unsigned ReqSlots = Reserved ? XreqReservedDepth : XbarDepth;
        localparam int unsigned RspSlots = Reserved ? 1 : XbarDepth;
        localparam int unsigned ReqCountW = $clog2(ReqSlots + 1);
        localparam int unsigned RspCountW = $clog2(RspSlots + 1);

        logic [ReqCountW-1:0] req_credits_q;
        logic [RspCountW-1:0] rsp_credits_q;
        logic                 req_send;
        logic                 req_return;
        logic                 rsp_send;
        logic                 rsp_return;

        assign req_send = cu_req_valid_i[c] && cu_req_banks_i[c][b] &&
            (cu_req_lane_i[c] == rz_lane_e'(l));
        assign req_return = Reserved ? cu_req_credit_reserved[c][b] : cu_req_credit_normal[c][b];
        assign rsp_send = bank_rsp_valid_i[b] && (bank_rsp_cu_i[b] == CuIdW'(c)) &&
            (bank_rsp_lane_i[b] == rz_lane_e'(l));
        assign rsp_return = Reserved ? bank_rsp_credit_reserved[b][c] :
            bank_rsp_credit_normal[b][c];

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            req_credits_q <= ReqCountW'(ReqSlots);
            rsp_credits_q <= RspCountW'(RspSlots);
          end else begin
            req_credits_q <= req_credits_q + ReqCountW'(req_return) - ReqCountW'(req_send);
            rsp_credits_q <= rsp_credits_q + RspCountW'(rsp_return) - RspCountW'(rsp_send);
          end
        end

        always_comb begin
          if (req_send) assume ((req_credits_q != '0) || req_return);
          if (rsp_send) assume ((rsp_credits_q != '0) || rsp_return);
        end
      end
    end
  end

  // A send names one bank or more, and only a normal-lane fence names more
  // than one. CUs send only drain traffic on the reserved lane.
  for (genvar c = 0; c < NumCu; c++) begin : g_cu_env
    always_comb begin
      if (cu_req_valid_i[c]) begin
        assume (cu_req_banks_i[c] != '0);
        if ((cu_req_banks_i[c] & (cu_req_banks_i[c] - 1'b1)) != '0) begin
          assume (cu_req_lane_i[c] == RZ_LANE_NORMAL && cu_req_i[c].kind == RZ_XREQ_FENCE);
        end
        if (cu_req_lane_i[c] == RZ_LANE_RESERVED) begin
          assume (((cu_req_i[c].kind == RZ_XREQ_WRITE) && cu_req_i[c].drain) ||
                  (cu_req_i[c].kind == RZ_XREQ_DRAIN_DONE));
          // Fields a reserved-lane flit does not carry are zero
          assume (cu_req_i[c].amo == rz_amo_e'(0) && !cu_req_i[c].size64 &&
                  cu_req_i[c].order == rz_order_e'(0) && cu_req_i[c].scope == rz_scope_e'(0));
          if (cu_req_i[c].kind == RZ_XREQ_DRAIN_DONE) begin
            assume (cu_req_i[c].id == '0 && !cu_req_i[c].drain);
          end
        end
      end
    end
  end

  // Banks report done only for flits they hold, and send drain commands
  // alone on the reserved lane
  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_env
    always_comb begin
      if (bank_done_valid_i[b]) begin
        assume (32'(bank_done_cu_i[b]) < NumCu);
        assume (held_q[b][bank_done_cu_i[b]][bank_done_lane_i[b]]);
      end
      if (bank_rsp_valid_i[b]) begin
        assume (32'(bank_rsp_cu_i[b]) < NumCu);
        assume ((bank_rsp_lane_i[b] == RZ_LANE_RESERVED) ==
                (bank_rsp_i[b].kind == RZ_XRSP_DRAIN_CMD));
        if (bank_rsp_lane_i[b] == RZ_LANE_RESERVED) begin
          assume (bank_rsp_i[b].id == '0 && !bank_rsp_i[b].err && !bank_rsp_i[b].inval);
        end
      end
    end
  end

endmodule
