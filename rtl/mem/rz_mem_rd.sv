// Read path of one memory port. Line reads wait in the banks' input buffers
// and are taken round-robin into a check stage that compares the line with
// every slot of the outstanding-write table. A read that hits a write-back of
// its line is parked with a mask of the slots it waits for and leaves once
// they are all freed, while reads behind it carry on. R beats are registered
// and steered to their bank by ID.
module rz_mem_rd
  import rz_pkg::*;
#(
    parameter int unsigned NumPortBanks = 2,
    parameter int unsigned OwtDepth = 128,
    parameter int unsigned HazardTagW = 24,
    parameter int unsigned NumPark = 4,
    parameter type mem_rd_t = rz_mem_rd_t,
    parameter type mem_fill_t = rz_mem_fill_t,
    localparam int unsigned NumIds = 1 << AxiIdW,
    localparam int unsigned NumHeld = 2 * NumPortBanks
) (
    input logic clk_i,
    // Assertions read rst_ni, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic enable_i,

    // Heads of the banks' read buffers
    input  logic    [NumPortBanks-1:0] head_valid_i,
    output logic    [NumPortBanks-1:0] pop_o,
    input  mem_rd_t                    head_i      [NumPortBanks],

    // Write-backs still in the banks' input buffers
    input logic [   NumHeld-1:0] held_valid_i,
    input logic [HazardTagW-1:0] held_tag_i  [NumHeld],

    // Fill beats
    output logic      [NumPortBanks-1:0] fill_valid_o,
    output mem_fill_t                    fill_o      [NumPortBanks],

    // Write-back hazard
    output logic [HazardTagW-1:0] lookup_tag_o,
    input  logic [  OwtDepth-1:0] lookup_match_i,
    input  logic [  OwtDepth-1:0] slot_valid_i,

    // AXI read address
    output logic                 ar_valid_o,
    input  logic                 ar_ready_i,
    output logic [   AxiIdW-1:0] ar_id_o,
    output logic [LineAddrW-1:0] ar_line_o,

    // AXI read data, always taken
    input logic              r_valid_i,
    input logic [AxiIdW-1:0] r_id_i,
    input logic [ BeatW-1:0] r_data_i,
    input logic [       1:0] r_resp_i,
    input logic              r_last_i,

    // Read error report
    output logic             err_valid_o,
    output logic [AddrW-1:0] err_addr_o
);

  localparam int unsigned BankSelW = rz_clog2(NumPortBanks);
  localparam int unsigned ParkW = rz_clog2(NumPark);

  typedef struct packed {
    logic [AxiIdW-1:0]    id;
    logic [LineAddrW-1:0] line;
  } ar_entry_t;

  // Bank arbitration
  logic      [NumPortBanks-1:0] held_block;
  logic      [NumPortBanks-1:0] eligible;
  logic      [NumPortBanks-1:0] grant;
  logic      [    BankSelW-1:0] grant_idx;
  logic                         grant_valid;
  logic                         take;

  // Check stage
  logic                         check_valid_q;
  ar_entry_t                    check_q;
  logic                         hazard;
  logic                         check_to_ar;
  logic                         check_to_park;
  logic                         check_moves;
  logic                         check_free;

  // Parked reads
  logic      [     NumPark-1:0] park_valid_q;
  ar_entry_t                    park_q        [NumPark];
  logic      [    OwtDepth-1:0] park_mask_q   [NumPark];
  logic      [     NumPark-1:0] park_ready;
  logic      [     NumPark-1:0] park_free;
  logic      [       ParkW-1:0] release_idx;
  logic      [       ParkW-1:0] free_idx;
  logic                         park_release;

  // AR queue
  logic                         ar_push;
  logic                         ar_push_ready;
  ar_entry_t                    ar_push_entry;
  ar_entry_t                    ar_head;

  // R beats
  logic      [NumPortBanks-1:0] fill_valid_q;
  logic                         r_valid;
  logic      [      AxiIdW-1:0] r_id_q;
  logic      [       BeatW-1:0] r_data_q;
  logic                         r_err_q;
  logic                         r_last_q;
  logic      [      NumIds-1:0] line_err_q;
  logic                         report;
  logic                         err_pending_q;
  logic      [   LineAddrW-1:0] err_line;

  // A write-back still in an input buffer has no table slot yet, so a read of
  // its line waits in its own buffer until the write-back has moved on.
  always_comb begin
    for (int unsigned bank = 0; bank < NumPortBanks; bank++) begin
      held_block[bank] = 1'b0;
      for (int unsigned held = 0; held < NumHeld; held++) begin
        if (held_valid_i[held] && (held_tag_i[held] == head_i[bank].line[HazardTagW-1:0])) begin
          held_block[bank] = 1'b1;
        end
      end
    end
  end

  assign eligible = head_valid_i & ~held_block;

  // Bank arbitration
  rz_rr_arb #(
      .N(NumPortBanks)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (eligible),
      .advance_i    (take),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid)
  );

  // The check stage moves only when both the park slots and the AR queue
  // have room, so the slot compare stays off the path to the buffers.
  assign check_moves = ar_push_ready && !park_release && (park_free != '0);
  assign check_free = !check_valid_q || check_moves;
  assign take = grant_valid && check_free;
  assign pop_o = grant & {NumPortBanks{check_free}};

  // Check stage
  assign lookup_tag_o = check_q.line[HazardTagW-1:0];
  assign hazard = (lookup_match_i != '0);
  assign check_to_park = check_valid_q && hazard && check_moves;
  assign check_to_ar = check_valid_q && !hazard && check_moves;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_q       <= '0;
    end else if (check_free) begin
      check_valid_q <= take;
      if (take) begin
        check_q.id   <= AxiIdW'({grant_idx, head_i[grant_idx].mshr});
        check_q.line <= head_i[grant_idx].line;
      end
    end
  end

  // Park slots
  always_comb begin
    park_free = ~park_valid_q;
    release_idx = '0;
    free_idx = '0;
    for (int slot = NumPark - 1; slot >= 0; slot--) begin
      park_ready[slot] = park_valid_q[slot] && (park_mask_q[slot] == '0);
    end
    for (int slot = NumPark - 1; slot >= 0; slot--) begin
      if (park_ready[slot]) release_idx = ParkW'(slot);
      if (park_free[slot]) free_idx = ParkW'(slot);
    end
  end

  assign park_release = (park_ready != '0) && ar_push_ready;

  // A slot leaves the mask once its write is acknowledged. Writes handed over
  // after the check are newer than the read and are never waited for.
  for (genvar slot = 0; slot < NumPark; slot++) begin : g_park
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        park_valid_q[slot] <= 1'b0;
        park_mask_q[slot]  <= '0;
        park_q[slot]       <= '0;
      end else if (check_to_park && (free_idx == ParkW'(slot))) begin
        park_valid_q[slot] <= 1'b1;
        park_mask_q[slot]  <= lookup_match_i;
        park_q[slot]       <= check_q;
      end else begin
        if (park_release && (release_idx == ParkW'(slot))) park_valid_q[slot] <= 1'b0;
        park_mask_q[slot] <= park_mask_q[slot] & slot_valid_i;
      end
    end
  end

  // AR queue, parked reads first because they are older
  assign ar_push = park_release || check_to_ar;
  assign ar_push_entry = park_release ? park_q[release_idx] : check_q;

  // The queue's fill level is not needed here.
  /* verilator lint_off PINCONNECTEMPTY */
  rz_fifo #(
      .data_t(ar_entry_t),
      .Depth (2)
  ) u_ar_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(ar_push),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_push_entry),
      .pop_valid_o (ar_valid_o),
      .pop_ready_i (ar_ready_i),
      .pop_data_o  (ar_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ar_id_o   = ar_head.id;
  assign ar_line_o = ar_head.line;

  // Line address per ID, read back only for errors
  rz_ram_1r1w #(
      .Depth(NumIds),
      .Width(LineAddrW)
  ) u_line_ram (
      .clk_i  (clk_i),
      .we_i   (ar_push),
      .waddr_i(ar_push_entry.id),
      .wdata_i(ar_push_entry.line),
      .re_i   (report),
      .raddr_i(r_id_q),
      .rdata_o(err_line)
  );

  // R beat register, with the valid already steered to its bank
  for (genvar bank = 0; bank < NumPortBanks; bank++) begin : g_fill
    logic bank_hit;

    if (NumPortBanks > 1) begin : g_select
      assign bank_hit = (r_id_i[AxiIdW-1] == 1'(bank));
    end else begin : g_single
      assign bank_hit = 1'b1;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) fill_valid_q[bank] <= 1'b0;
      else fill_valid_q[bank] <= r_valid_i && enable_i && bank_hit;
    end

    always_comb begin
      fill_o[bank] = '0;
      fill_o[bank].mshr = r_id_q[MshrIdW-1:0];
      fill_o[bank].last = r_last_q;
      fill_o[bank].data = r_data_q;
      fill_o[bank].err = r_err_q;
    end
  end

  assign fill_valid_o = fill_valid_q;
  assign r_valid = (fill_valid_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_id_q   <= '0;
      r_err_q  <= 1'b0;
      r_last_q <= 1'b0;
    end else if (r_valid_i) begin
      r_id_q   <= r_id_i;
      r_err_q  <= (r_resp_i == AxiRespSlverr) || (r_resp_i == AxiRespDecerr);
      r_last_q <= r_last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_i) r_data_q <= r_data_i;
  end

  // One error report per line, on its first failing beat
  assign report = r_valid && r_err_q && !line_err_q[r_id_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_err_q    <= '0;
      err_pending_q <= 1'b0;
    end else begin
      err_pending_q <= report;
      if (r_valid) line_err_q[r_id_q] <= r_err_q && !r_last_q;
    end
  end

  assign err_valid_o = err_pending_q;
  assign err_addr_o  = {err_line, OffsetW'(0)};

`ifndef SYNTHESIS
  park_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_to_park |-> !check_to_ar);
  check_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid_q && !check_free |=> check_valid_q && $stable(
      check_q
  ));
  one_pop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_o));
  pop_not_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_o & held_block) == '0);
  one_fill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(fill_valid_o));
  parked_waits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_to_park |=> (park_valid_q != '0));
`endif

endmodule
