// Memory port read ID and write-back queue properties, bound into rz_mem_port
module rz_mem_props
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter int unsigned NumPortBanks = 2,
    localparam int unsigned Depth = Cfg.wbq_depth,
    localparam int unsigned NumIds = 1 << AxiIdW,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       [NumPortBanks-1:0] wb_valid_i,
    input logic       [NumPortBanks-1:0] wb_ready_o,
    input rz_mem_wb_t                    wb_i      [NumPortBanks],

    input rz_axi_req_t axi_req_o,
    input rz_axi_rsp_t axi_rsp_i
);

  // The proofs compare one byte and its strobe of each beat, because the
  // solver is free to pick the data, while the simulation compares the whole
  // beat
`ifdef FORMAL
  localparam int unsigned KeyBytes = 1;
`else
  localparam int unsigned KeyBytes = BeatW / 8;
`endif

  typedef struct packed {
    logic [KeyBytes*8-1:0] data;
    logic [KeyBytes-1:0]   strb;
  } beat_key_t;

  typedef struct packed {
    logic [LineAddrW-1:0] line;
    beat_key_t [1:0]      beat;
  } wb_key_t;

  function automatic beat_key_t beat_key(logic [BeatW-1:0] data, logic [BeatW/8-1:0] strb);
    beat_key_t key;
    key.data = data[KeyBytes*8-1:0];
    key.strb = strb[KeyBytes-1:0];
    return key;
  endfunction

  function automatic wb_key_t wb_key(rz_mem_wb_t wb);
    wb_key_t key;
    key.line = wb.line;
    for (int unsigned b = 0; b < 2; b++) begin
      key.beat[b] = beat_key(wb.data[b*BeatW+:BeatW], wb.strb[b*BeatW/8+:BeatW/8]);
    end
    return key;
  endfunction

  // Reads in flight per ID
  logic [NumIds-1:0] reading_q;
  logic              ar_fire;
  logic              r_last_fire;

  assign ar_fire = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign r_last_fire = axi_rsp_i.r_valid && axi_req_o.r_ready && axi_rsp_i.r.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q <= '0;
    end else begin
      if (r_last_fire) reading_q[axi_rsp_i.r.id] <= 1'b0;
      if (ar_fire) reading_q[axi_req_o.ar.id] <= 1'b1;
    end
  end

  // Write-backs taken from the banks whose last W beat has not gone, in
  // queue order, with the AWs sent and the beat of the head
  wb_key_t                 entry_q[Depth];
  logic    [   CountW-1:0] count_q;
  logic    [   CountW-1:0] aw_sent_q;
  logic                    beat_q;
  logic                    accept;
  logic    [$clog2(NumPortBanks+1)-1:0] accepts;
  wb_key_t                 accepted;
  logic                    aw_fire;
  logic                    w_fire;
  logic                    w_last_fire;

  always_comb begin
    accepts  = '0;
    accepted = '0;
    for (int unsigned b = 0; b < NumPortBanks; b++) begin
      if (wb_valid_i[b] && wb_ready_o[b]) begin
        accepts  = accepts + 1'b1;
        accepted = wb_key(wb_i[b]);
      end
    end
  end

  assign accept = (accepts != '0);
  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign w_last_fire = w_fire && axi_req_o.w.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      aw_sent_q <= '0;
      beat_q    <= 1'b0;
    end else begin
      if (w_last_fire) begin
        for (int unsigned e = 0; e + 1 < Depth; e++) entry_q[e] <= entry_q[e+1];
      end
      if (accept) entry_q[32'(count_q)-32'(w_last_fire)] <= accepted;
      count_q <= count_q + CountW'(accept) - CountW'(w_last_fire);
      aw_sent_q <= aw_sent_q + CountW'(aw_fire) - CountW'(w_last_fire);
      if (w_fire) beat_q <= !axi_req_o.w.last;
    end
  end

  // One read per ID, one write-back taken per cycle and only into a slot
  // whose last beat has gone, and AW and W in queue order with the data the
  // bank handed over
  logic ar_ok;
  logic accept_ok;
  logic aw_ok;
  logic w_ok;

  assign ar_ok = !ar_fire || !reading_q[axi_req_o.ar.id];
  assign accept_ok = (accepts <= 1) &&
      (!accept || (32'(count_q) - 32'(w_last_fire) < Depth));
  assign aw_ok = !aw_fire || ((aw_sent_q < count_q) &&
      (axi_req_o.aw.addr[AddrW-1:OffsetW] == entry_q[aw_sent_q].line));
  assign w_ok = !w_fire || ((aw_sent_q != '0) && (axi_req_o.w.last == beat_q) &&
      (beat_key(axi_req_o.w.data, axi_req_o.w.strb) == entry_q[0].beat[beat_q]));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (ar_ok);
      assert (accept_ok);
      assert (aw_ok);
      assert (w_ok);
    end
  end
`else
  one_read_per_id_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> !reading_q[axi_req_o.ar.id]);
  one_accept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accepts <= 1);
  wb_slot_freed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> 32'(count_q) - 32'(w_last_fire) < Depth);
  aw_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_fire |-> (aw_sent_q < count_q) &&
      (axi_req_o.aw.addr[AddrW-1:OffsetW] == entry_q[aw_sent_q].line));
  w_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_fire |-> (aw_sent_q != '0) && (axi_req_o.w.last == beat_q) &&
      (beat_key(axi_req_o.w.data, axi_req_o.w.strb) == entry_q[0].beat[beat_q]));
`endif

endmodule

bind rz_mem_port rz_mem_props #(
    .Cfg(Cfg),
    .NumPortBanks(NumPortBanks)
) u_mem_props (
    .*
);
