// Write-back queue of one memory port. Write-backs are taken round-robin from
// the heads of the banks' input buffers into one in-order queue, with line and
// strobe data in a one-read one-write RAM. Each entry sends its AW first and then its two W
// beats, and the data entry is freed when the last beat is accepted.
module rz_mem_wbq
  import rz_pkg::*;
#(
    parameter int unsigned NumPortBanks = 2,
    parameter int unsigned Depth = 16,
    parameter type mem_wb_t = rz_mem_wb_t,
    localparam int unsigned BankSelW = rz_clog2(NumPortBanks)
) (
    input logic clk_i,
    // Assertions read rst_ni, which lint takes for a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Heads of the banks' write-back buffers
    input  logic    [NumPortBanks-1:0] head_valid_i,
    output logic    [NumPortBanks-1:0] pop_o,
    input  mem_wb_t                    head_i      [NumPortBanks],

    // Outstanding-write table slot
    output logic                 alloc_valid_o,
    input  logic                 alloc_ready_i,
    output logic [ BankSelW-1:0] alloc_bank_o,
    output logic [LineAddrW-1:0] alloc_line_o,

    // AXI write address
    output logic                 aw_valid_o,
    input  logic                 aw_ready_i,
    output logic [ BankSelW-1:0] aw_bank_o,
    output logic [LineAddrW-1:0] aw_line_o,

    // AXI write data
    output logic               w_valid_o,
    input  logic               w_ready_i,
    output logic [  BeatW-1:0] w_data_o,
    output logic [BeatW/8-1:0] w_strb_o,
    output logic               w_last_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned EntryW = LineW + LineBytes;
  localparam int unsigned BeatBytes = BeatW / 8;

  // Queue pointers and counts
  logic [        PtrW-1:0] alloc_ptr_q;
  logic [        PtrW-1:0] aw_ptr_q;
  logic [        PtrW-1:0] read_ptr_q;
  logic [      CountW-1:0] count_q;
  logic [      CountW-1:0] aw_pending_q;
  logic [      CountW-1:0] read_pending_q;
  logic [   LineAddrW-1:0] line_q         [Depth];
  logic [    BankSelW-1:0] bank_q         [Depth];

  // Handover arbitration
  logic [NumPortBanks-1:0] grant;
  logic [    BankSelW-1:0] grant_idx;
  logic                    grant_valid;
  logic                    space;
  logic                    accept;

  // Data path
  logic                    aw_fire;
  logic                    read_fire;
  logic                    line_valid_q;
  logic                    beat_q;
  logic [      EntryW-1:0] line_data;
  logic                    w_load;
  logic                    w_last_fire;
  logic                    w_valid_q;
  logic [       BeatW-1:0] w_data_q;
  logic [   BeatBytes-1:0] w_strb_q;
  logic                    w_last_q;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Handover
  rz_rr_arb #(
      .N(NumPortBanks)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (head_valid_i),
      .advance_i    (accept),
      .grant_o      (grant),
      .grant_idx_o  (grant_idx),
      .grant_valid_o(grant_valid)
  );

  assign space = (count_q != CountW'(Depth)) && alloc_ready_i;
  assign accept = grant_valid && space;
  assign pop_o = grant & {NumPortBanks{space}};
  assign alloc_valid_o = accept;
  assign alloc_bank_o = grant_idx;
  assign alloc_line_o = head_i[grant_idx].line;

  // Write address
  assign aw_valid_o = (aw_pending_q != '0);
  assign aw_bank_o = bank_q[aw_ptr_q];
  assign aw_line_o = line_q[aw_ptr_q];
  assign aw_fire = aw_valid_o && aw_ready_i;

  // A W beat only leaves after its own AW, so the slave never sees data
  // ahead of an address.
  assign w_load = line_valid_q && (!w_valid_q || w_ready_i);
  assign read_fire = (read_pending_q != '0) && (!line_valid_q || (w_load && beat_q));
  assign w_last_fire = w_valid_q && w_ready_i && w_last_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      line_q[alloc_ptr_q] <= head_i[grant_idx].line;
      bank_q[alloc_ptr_q] <= grant_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q    <= '0;
      aw_ptr_q       <= '0;
      read_ptr_q     <= '0;
      count_q        <= '0;
      aw_pending_q   <= '0;
      read_pending_q <= '0;
    end else begin
      if (accept) alloc_ptr_q <= next_ptr(alloc_ptr_q);
      if (aw_fire) aw_ptr_q <= next_ptr(aw_ptr_q);
      if (read_fire) read_ptr_q <= next_ptr(read_ptr_q);
      count_q <= count_q + CountW'(accept) - CountW'(w_last_fire);
      aw_pending_q <= aw_pending_q + CountW'(accept) - CountW'(aw_fire);
      read_pending_q <= read_pending_q + CountW'(aw_fire) - CountW'(read_fire);
    end
  end

  // Entry data
  rz_ram_1r1w #(
      .Depth(Depth),
      .Width(EntryW)
  ) u_data_ram (
      .clk_i  (clk_i),
      .we_i   (accept),
      .waddr_i(alloc_ptr_q),
      .wdata_i({head_i[grant_idx].strb, head_i[grant_idx].data}),
      .re_i   (read_fire),
      .raddr_i(read_ptr_q),
      .rdata_o(line_data)
  );

  // Line buffer is the RAM output register, split into two beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid_q <= 1'b0;
      beat_q       <= 1'b0;
    end else if (read_fire) begin
      line_valid_q <= 1'b1;
      beat_q       <= 1'b0;
    end else if (w_load) begin
      line_valid_q <= !beat_q;
      beat_q       <= !beat_q;
    end
  end

  // W register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
    end else if (w_load) begin
      w_valid_q <= 1'b1;
      w_last_q  <= beat_q;
    end else if (w_ready_i) begin
      w_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_q <= beat_q ? line_data[BeatW+:BeatW] : line_data[0+:BeatW];
      w_strb_q <= beat_q ? line_data[LineW+BeatBytes+:BeatBytes] : line_data[LineW+:BeatBytes];
    end
  end

  assign w_valid_o = w_valid_q;
  assign w_data_o  = w_data_q;
  assign w_strb_o  = w_strb_q;
  assign w_last_o  = w_last_q;

`ifndef SYNTHESIS
  count_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));
  aw_within_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_pending_q <= count_q);
  read_within_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (aw_pending_q + read_pending_q) <= count_q);
  free_needs_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_last_fire |-> (count_q > aw_pending_q + read_pending_q));
  one_pop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_o));
`endif

endmodule
