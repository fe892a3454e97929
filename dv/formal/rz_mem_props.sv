// Memory port read ID and write-back queue properties, bound into rz_mem_port
module rz_mem_props
  import rz_pkg::*;
#(
    parameter rz_cfg_t Cfg = RzDefaultCfg,
    parameter int unsigned NumPortBanks = 2,
    localparam int unsigned Depth = Cfg.wbq_depth,
    localparam int unsigned NumIds = 1 << AxiIdW,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned BankSelW = rz_clog2(NumPortBanks),
    localparam int unsigned NumWaiting = 2,
    localparam int unsigned WaitW = $clog2(NumWaiting + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       [NumPortBanks-1:0] wb_valid_i,
    input logic       [NumPortBanks-1:0] wb_ready_o,
    input rz_mem_wb_t                    wb_i      [NumPortBanks],

    input logic                alloc_valid,
    input logic [BankSelW-1:0] alloc_bank,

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

  // Write-backs each bank handed over that have not entered the queue yet,
  // oldest first. The port buffers at most two per bank.
  wb_key_t                    waiting_q   [NumPortBanks] [NumWaiting + 1];
  logic    [       WaitW-1:0] wait_count_q[NumPortBanks];
  logic    [NumPortBanks-1:0] handover;
  logic    [NumPortBanks-1:0] enqueue;
  wb_key_t                    queued;

  always_comb begin
    for (int unsigned b = 0; b < NumPortBanks; b++) begin
      handover[b] = wb_valid_i[b] && wb_ready_o[b];
      enqueue[b]  = alloc_valid && (32'(alloc_bank) == b);
    end
    queued = waiting_q[alloc_bank][0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned b = 0; b < NumPortBanks; b++) wait_count_q[b] <= '0;
    end else begin
      for (int unsigned b = 0; b < NumPortBanks; b++) begin
        if (enqueue[b]) begin
          for (int unsigned e = 0; e < NumWaiting; e++) waiting_q[b][e] <= waiting_q[b][e+1];
        end
        if (handover[b]) begin
          waiting_q[b][32'(wait_count_q[b])-32'(enqueue[b])] <= wb_key(wb_i[b]);
        end
        wait_count_q[b] <= wait_count_q[b] + WaitW'(handover[b]) - WaitW'(enqueue[b]);
      end
    end
  end

  // Write-backs in the queue whose last W beat has not gone, in queue order,
  // with the AWs sent and the beat of the head
  wb_key_t              entry_q     [Depth];
  logic    [CountW-1:0] count_q;
  logic    [CountW-1:0] aw_sent_q;
  logic                 beat_q;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 w_last_fire;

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
      if (alloc_valid) entry_q[32'(count_q)-32'(w_last_fire)] <= queued;
      count_q   <= count_q + CountW'(alloc_valid) - CountW'(w_last_fire);
      aw_sent_q <= aw_sent_q + CountW'(aw_fire) - CountW'(w_last_fire);
      if (w_fire) beat_q <= !axi_req_o.w.last;
    end
  end

  // One read per ID. A bank hands over a write-back only while it has fewer
  // than two waiting, and the queue takes the oldest waiting write-back of a
  // bank, one a cycle, only into a slot whose last beat has gone. AW and W
  // leave in queue order with the data the bank handed over.
  logic ar_ok;
  logic handover_ok;
  logic enqueue_ok;
  logic aw_ok;
  logic w_ok;

  always_comb begin
    handover_ok = 1'b1;
    for (int unsigned b = 0; b < NumPortBanks; b++) begin
      if (handover[b] && (32'(wait_count_q[b]) >= NumWaiting)) handover_ok = 1'b0;
    end
  end

  assign ar_ok = !ar_fire || !reading_q[axi_req_o.ar.id];
  assign enqueue_ok = !alloc_valid || ((wait_count_q[alloc_bank] != '0) &&
      (32'(count_q) - 32'(w_last_fire) < Depth));
  assign aw_ok = !aw_fire || ((aw_sent_q < count_q) &&
      (axi_req_o.aw.addr[AddrW-1:OffsetW] == entry_q[aw_sent_q].line));
  assign w_ok = !w_fire || ((aw_sent_q != '0) && (axi_req_o.w.last == beat_q) && (beat_key(
      axi_req_o.w.data, axi_req_o.w.strb
  ) == entry_q[0].beat[beat_q]));

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (ar_ok);
      assert (handover_ok);
      assert (enqueue_ok);
      assert (aw_ok);
      assert (w_ok);
    end
  end
`else
  one_read_per_id_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_ok);
  two_waiting_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) handover_ok);
  wb_slot_freed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enqueue_ok);
  aw_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_ok);
  w_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_ok);
`endif

endmodule

bind rz_mem_port rz_mem_props #(
    .Cfg(Cfg),
    .NumPortBanks(NumPortBanks)
) u_mem_props (.*);
