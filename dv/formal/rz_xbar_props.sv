// Crossbar order, flit and credit properties, bound into rz_xbar
module rz_xbar_props
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    localparam int unsigned NumCu = Cfg.num_cu,
    localparam int unsigned NumBanks = Cfg.num_banks,
    localparam int unsigned Depth = Cfg.xbar_depth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic     [   NumCu-1:0] cu_req_valid_i,
    input rz_xreq_t                cu_req_i                [NumCu],
    input logic     [NumBanks-1:0] cu_req_banks_i          [NumCu],
    input rz_lane_e                cu_req_lane_i           [NumCu],
    input logic     [NumBanks-1:0] cu_req_credit_normal_o  [NumCu],
    input logic     [NumBanks-1:0] cu_req_credit_reserved_o[NumCu],

    input logic     [NumBanks-1:0] bank_req_valid_o,
    input logic     [NumBanks-1:0] bank_req_ready_i,
    input rz_xreq_t                bank_req_o       [NumBanks],
    input rz_lane_e                bank_req_lane_o  [NumBanks],
    input logic     [NumBanks-1:0] bank_done_valid_i,
    input logic     [   CuIdW-1:0] bank_done_cu_i   [NumBanks],
    input rz_lane_e                bank_done_lane_i [NumBanks],
    input logic     [NumBanks-1:0] bank_done_retry_i,

    input logic     [NumBanks-1:0] bank_rsp_valid_i,
    input rz_xrsp_t                bank_rsp_i                [NumBanks],
    input logic     [   CuIdW-1:0] bank_rsp_cu_i             [NumBanks],
    input rz_lane_e                bank_rsp_lane_i           [NumBanks],
    input logic     [   NumCu-1:0] bank_rsp_credit_normal_o  [NumBanks],
    input logic     [   NumCu-1:0] bank_rsp_credit_reserved_o[NumBanks],

    input logic     [NumCu-1:0] cu_rsp_valid_o,
    input rz_xrsp_t             cu_rsp_o      [NumCu]
);

  // The proofs compare a key of each flit. Kind and id are enough for sby,
  // because the solver is free to pick distinct ids, while the simulation
  // compares the whole flit.
`ifdef FORMAL
  typedef logic [$bits(rz_xreq_kind_e)+TxnIdW:0] req_key_t;
  typedef logic [$bits(rz_xrsp_kind_e)+TxnIdW-1:0] rsp_key_t;

  function automatic req_key_t req_key(rz_xreq_t flit);
    return {flit.kind, flit.id, flit.drain};
  endfunction

  function automatic rsp_key_t rsp_key(rz_xrsp_t flit);
    return {flit.kind, flit.id};
  endfunction
`else
  typedef rz_xreq_t req_key_t;
  typedef rz_xrsp_t rsp_key_t;

  function automatic req_key_t req_key(rz_xreq_t flit);
    req_key_t key = flit;
    key.cu = '0;
    return key;
  endfunction

  function automatic rsp_key_t rsp_key(rz_xrsp_t flit);
    rsp_key_t key = flit;
    key.bank = '0;
    return key;
  endfunction
`endif

  for (genvar cu = 0; cu < NumCu; cu++) begin : g_cu
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
        localparam bit Reserved = (lane == int'(RZ_LANE_RESERVED));
        localparam int unsigned ReqSlots = Reserved ? XreqReservedDepth : Depth;
        localparam int unsigned RspSlots = Reserved ? 1 : Depth;
        localparam int unsigned ReqCountW = $clog2(ReqSlots + 1);
        localparam int unsigned RspCountW = $clog2(RspSlots + 1);

        // Requests of this (CU, bank, lane) that were sent and not yet
        // committed. A fence sent to several banks enters the queue of each.
        req_key_t                 req_entry_q  [ReqSlots];
        logic     [ReqCountW-1:0] req_count_q;
        logic                     req_commit_q;
        logic                     req_send;
        logic                     req_take;
        logic                     req_commit;
        logic                     req_credit;

        assign req_send = cu_req_valid_i[cu] && cu_req_banks_i[cu][bank] &&
            (cu_req_lane_i[cu] == rz_lane_e'(lane));
        assign req_take = bank_req_valid_o[bank] && bank_req_ready_i[bank] &&
            (bank_req_o[bank].cu == CuIdW'(cu)) && (bank_req_lane_o[bank] == rz_lane_e'(lane));
        assign req_commit = bank_done_valid_i[bank] && !bank_done_retry_i[bank] &&
            (bank_done_cu_i[bank] == CuIdW'(cu)) && (bank_done_lane_i[bank] == rz_lane_e'(lane));
        assign req_credit = Reserved ? cu_req_credit_reserved_o[cu][bank] :
            cu_req_credit_normal_o[cu][bank];

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            req_count_q  <= '0;
            req_commit_q <= 1'b0;
          end else begin
            req_commit_q <= req_commit;
            if (req_commit) begin
              for (int unsigned s = 0; s + 1 < ReqSlots; s++) req_entry_q[s] <= req_entry_q[s+1];
            end
            if (req_send) req_entry_q[32'(req_count_q)-32'(req_commit)] <= req_key(cu_req_i[cu]);
            req_count_q <= req_count_q + ReqCountW'(req_send) - ReqCountW'(req_commit);
          end
        end

        // Responses of this (bank, CU, lane) that were sent and not yet delivered
        rsp_key_t                 rsp_entry_q [RspSlots];
        logic     [RspCountW-1:0] rsp_count_q;
        logic                     rsp_send;
        logic                     rsp_deliver;
        logic                     rsp_credit;

        assign rsp_send = bank_rsp_valid_i[bank] && (bank_rsp_cu_i[bank] == CuIdW'(cu)) &&
            (bank_rsp_lane_i[bank] == rz_lane_e'(lane));
        assign rsp_deliver = cu_rsp_valid_o[cu] && (cu_rsp_o[cu].bank == BankIdW'(bank)) &&
            ((cu_rsp_o[cu].kind == RZ_XRSP_DRAIN_CMD) == Reserved);
        assign rsp_credit = Reserved ?
            bank_rsp_credit_reserved_o[bank][cu] : bank_rsp_credit_normal_o[bank][cu];

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            rsp_count_q <= '0;
          end else begin
            if (rsp_deliver) begin
              for (int unsigned s = 0; s + 1 < RspSlots; s++) rsp_entry_q[s] <= rsp_entry_q[s+1];
            end
            if (rsp_send)
              rsp_entry_q[32'(rsp_count_q)-32'(rsp_deliver)] <= rsp_key(bank_rsp_i[bank]);
            rsp_count_q <= rsp_count_q + RspCountW'(rsp_send) - RspCountW'(rsp_deliver);
          end
        end

        // A flit the bank takes is the oldest one of its source that the
        // bank has not committed, and a commit or delivery has a flit behind
        // it. A request credit comes back exactly in the cycle after each
        // commit, and a response credit exactly with each delivery, so no
        // send lands on a lane whose slots are all taken.
        logic req_take_ok;
        logic req_commit_ok;
        logic req_credit_ok;
        logic req_room_ok;
        logic rsp_deliver_ok;
        logic rsp_credit_ok;
        logic rsp_room_ok;

        assign req_take_ok = !req_take || ((req_count_q != '0) && (req_key(
            bank_req_o[bank]
        ) == req_entry_q[0]));
        assign req_commit_ok = !req_commit || (req_count_q != '0);
        assign req_credit_ok = (req_credit == req_commit_q);
        assign req_room_ok = !req_send || (32'(req_count_q) < ReqSlots);
        assign rsp_deliver_ok = !rsp_deliver || ((rsp_count_q != '0) && (rsp_key(
            cu_rsp_o[cu]
        ) == rsp_entry_q[0]));
        assign rsp_credit_ok = (rsp_credit == rsp_deliver);
        assign rsp_room_ok = !rsp_send || (32'(rsp_count_q) - 32'(rsp_deliver) < RspSlots);

`ifdef FORMAL
        always_comb begin
          if (rst_ni) begin
            assert (req_take_ok);
            assert (req_commit_ok);
            assert (req_credit_ok);
            assert (req_room_ok);
            assert (rsp_deliver_ok);
            assert (rsp_credit_ok);
            assert (rsp_room_ok);
          end
        end
`else
        req_in_order_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            req_take |-> (req_count_q != '0) && (req_key(
            bank_req_o[bank]
        ) == req_entry_q[0]));
        req_commit_sent_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni) req_commit |-> req_count_q != '0);
        req_credit_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni) req_credit == req_commit_q);
        req_room_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            req_send |-> 32'(req_count_q) < ReqSlots);
        rsp_in_order_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            rsp_deliver |-> (rsp_count_q != '0) && (rsp_key(
            cu_rsp_o[cu]
        ) == rsp_entry_q[0]));
        rsp_credit_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_credit == rsp_deliver);
        rsp_room_a :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            rsp_send |-> 32'(rsp_count_q) - 32'(rsp_deliver) < RspSlots);
`endif
      end
    end
  end

endmodule

bind rz_xbar rz_xbar_props #(.Cfg(Cfg)) u_xbar_props (.*);
