// Outstanding-write table of one memory port. A slot is taken when a bank
// hands over a write-back and freed when its B response arrives, so the table
// covers both queued and unacknowledged writes. B responses come back in order
// per AWID, which is one per bank, so each bank keeps its slots on a linked
// list in handover order and a response always retires the head of its list.
module rz_mem_owt
  import rz_pkg::*;
#(
    parameter int unsigned NumPortBanks = 2,
    parameter int unsigned Depth = 128,
    parameter int unsigned HazardTagW = 24,
    localparam int unsigned SlotW = $clog2(Depth),
    localparam int unsigned BankSelW = rz_clog2(NumPortBanks),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    // Assertions read rst_ni, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Slot allocation at write-back handover
    input  logic                 alloc_valid_i,
    output logic                 alloc_ready_o,
    input  logic [ BankSelW-1:0] alloc_bank_i,
    input  logic [LineAddrW-1:0] alloc_line_i,

    // Write response
    input logic                resp_valid_i,
    input logic [BankSelW-1:0] resp_bank_i,
    input logic                resp_err_i,

    // Read hazard lookup
    input  logic [HazardTagW-1:0] lookup_tag_i,
    output logic [     Depth-1:0] lookup_match_o,
    output logic [     Depth-1:0] slot_valid_o,

    // Drain, with the write-backs each bank's input buffer holds after this
    // cycle
    input  logic [NumPortBanks-1:0] drain_req_i,
    input  logic [             1:0] held_count_i[NumPortBanks],
    output logic [NumPortBanks-1:0] drain_done_o,

    // Write error report
    output logic             err_valid_o,
    output logic [AddrW-1:0] err_addr_o
);

  // Slot state
  logic [       Depth-1:0] valid_q;
  logic [  HazardTagW-1:0] tag_q          [       Depth];
  logic [       SlotW-1:0] next_q         [       Depth];
  logic [      CountW-1:0] total_count_q;

  // Per-bank lists
  logic [       SlotW-1:0] head_q         [NumPortBanks];
  logic [       SlotW-1:0] tail_q         [NumPortBanks];
  logic [      CountW-1:0] bank_count_q   [NumPortBanks];
  logic [      CountW-1:0] bank_count_next[NumPortBanks];
  logic [      CountW-1:0] drain_count    [NumPortBanks];
  logic [      CountW-1:0] drain_left_q   [NumPortBanks];
  logic [NumPortBanks-1:0] drain_done_q;

  logic                    alloc;
  logic [       SlotW-1:0] free_slot;
  logic [       SlotW-1:0] retire_slot;
  logic [NumPortBanks-1:0] bank_alloc;
  logic [NumPortBanks-1:0] bank_retire;
  logic                    err_pending_q;
  logic [   LineAddrW-1:0] err_line;

  assign alloc_ready_o = (total_count_q != CountW'(Depth));
  assign alloc = alloc_valid_i && alloc_ready_o;
  assign retire_slot = head_q[resp_bank_i];
  assign slot_valid_o = valid_q;

  // Lowest free slot
  // The search is a balanced tree of pairwise picks, heap-ordered with the
  // leaves at Depth-1 and up, because a plain loop maps to a chain through
  // every slot that does not fit in the cycle.
  logic [2*Depth-2:0] node_free;
  logic [  SlotW-1:0] node_slot [2*Depth-1];

  for (genvar slot = 0; slot < Depth; slot++) begin : g_leaf
    assign node_free[Depth-1+slot] = !valid_q[slot];
    assign node_slot[Depth-1+slot] = SlotW'(slot);
  end

  for (genvar node = 0; node < Depth - 1; node++) begin : g_node
    assign node_free[node] = node_free[2*node+1] || node_free[2*node+2];
    assign node_slot[node] = node_free[2*node+1] ? node_slot[2*node+1] : node_slot[2*node+2];
  end

  assign free_slot = node_slot[0];

  // Hazard compare
  always_comb begin
    for (int unsigned slot = 0; slot < Depth; slot++) begin
      lookup_match_o[slot] = valid_q[slot] && (tag_q[slot] == lookup_tag_i);
    end
  end

  // Slot valid bits and total count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      total_count_q <= '0;
    end else begin
      if (alloc) valid_q[free_slot] <= 1'b1;
      if (resp_valid_i) valid_q[retire_slot] <= 1'b0;
      if (alloc && !resp_valid_i) total_count_q <= total_count_q + 1'b1;
      else if (!alloc && resp_valid_i) total_count_q <= total_count_q - 1'b1;
    end
  end

  // Tags and links are only read for valid slots
  always_ff @(posedge clk_i) begin
    if (alloc) tag_q[free_slot] <= alloc_line_i[HazardTagW-1:0];
    for (int unsigned bank = 0; bank < NumPortBanks; bank++) begin
      if (bank_alloc[bank] && (bank_count_q[bank] != '0)) next_q[tail_q[bank]] <= free_slot;
    end
  end

  // Bank lists and drains
  for (genvar bank = 0; bank < NumPortBanks; bank++) begin : g_bank
    assign bank_alloc[bank] = alloc && (alloc_bank_i == BankSelW'(bank));
    assign bank_retire[bank] = resp_valid_i && (resp_bank_i == BankSelW'(bank));
    assign bank_count_next[bank] = bank_count_q[bank] + CountW'(bank_alloc[bank])
        - CountW'(bank_retire[bank]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_q[bank]       <= '0;
        tail_q[bank]       <= '0;
        bank_count_q[bank] <= '0;
      end else begin
        bank_count_q[bank] <= bank_count_next[bank];
        if (bank_alloc[bank]) tail_q[bank] <= free_slot;
        if (bank_alloc[bank] && (bank_count_next[bank] == CountW'(1))) begin
          head_q[bank] <= free_slot;
        end else if (bank_retire[bank]) begin
          head_q[bank] <= next_q[head_q[bank]];
        end
      end
    end

    // A drain waits for every write-back of its bank in the table and in the
    // input buffer, including one handed over in the same cycle as the
    // request. They all retire ahead of anything handed over later, because B
    // responses come back in order per bank.
    assign drain_count[bank] = bank_count_next[bank] + CountW'(held_count_i[bank]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        drain_left_q[bank] <= '0;
        drain_done_q[bank] <= 1'b0;
      end else if (drain_req_i[bank]) begin
        drain_left_q[bank] <= drain_count[bank];
        drain_done_q[bank] <= (drain_count[bank] == '0);
      end else if ((drain_left_q[bank] != '0) && bank_retire[bank]) begin
        drain_left_q[bank] <= drain_left_q[bank] - 1'b1;
        drain_done_q[bank] <= (drain_left_q[bank] == CountW'(1));
      end else begin
        drain_done_q[bank] <= 1'b0;
      end
    end
  end

  assign drain_done_o = drain_done_q;

  // Full line addresses, read back only for errors
  rz_ram_1r1w #(
      .Depth(Depth),
      .Width(LineAddrW)
  ) u_line_ram (
      .clk_i  (clk_i),
      .we_i   (alloc),
      .waddr_i(free_slot),
      .wdata_i(alloc_line_i),
      .re_i   (resp_valid_i && resp_err_i),
      .raddr_i(retire_slot),
      .rdata_o(err_line)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) err_pending_q <= 1'b0;
    else err_pending_q <= resp_valid_i && resp_err_i;
  end

  assign err_valid_o = err_pending_q;
  assign err_addr_o  = {err_line, OffsetW'(0)};

`ifndef SYNTHESIS
  logic [CountW-1:0] bank_count_sum;
  logic [       1:0] held_count_q   [NumPortBanks];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < NumPortBanks; bank++) held_count_q[bank] <= '0;
    end else begin
      held_count_q <= held_count_i;
    end
  end

  always_comb begin
    bank_count_sum = '0;
    for (int unsigned bank = 0; bank < NumPortBanks; bank++) begin
      bank_count_sum = bank_count_sum + bank_count_q[bank];
    end
  end

  occupancy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) total_count_q == CountW'($countones(
      valid_q
  )));
  bank_sum_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_count_sum == total_count_q);
  occupancy_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) total_count_q <= CountW'(Depth));
  depth_power_of_two_a :
  assert property (@(posedge clk_i) (1 << SlotW) == Depth);
  free_slot_found_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> node_free[0] && !valid_q[free_slot]);
  alloc_when_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> alloc_ready_o);
  resp_when_outstanding_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resp_valid_i |-> (bank_count_q[resp_bank_i] != '0));
  retire_valid_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) resp_valid_i |-> valid_q[retire_slot]);
  bank_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!alloc_valid_i || (32'(alloc_bank_i) < NumPortBanks))
      && (!resp_valid_i || (32'(resp_bank_i) < NumPortBanks)));
  for (genvar bank = 0; bank < NumPortBanks; bank++) begin : g_drain_check
    one_drain_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_req_i[bank] |-> (drain_left_q[bank] == '0));
    drain_within_count_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_left_q[bank] <= bank_count_q[bank] + CountW'(held_count_q[bank]));
  end
`endif

endmodule
