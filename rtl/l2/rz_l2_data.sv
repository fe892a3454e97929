// L2 data array: four sub-banks interleaved by set[1:0], each two 256-bit
// halves of single-port RAM, and the write-retire buffer. The D stage reads a
// whole line or writes one fill beat into a half, skipping the dirty bytes of
// a partial line that the fill completes. Merged lines from the W
// stage wait in the retire buffer and are written to any sub-bank the D stage
// leaves idle. Reads of a line that is still in the buffer, or being pushed
// into it, are served from there.
module rz_l2_data
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter int unsigned RetireDepth = 8,
    localparam int unsigned CountW = $clog2(RetireDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // D stage access
    input logic              read_i,
    input logic              fill_i,
    input logic              fill_half_i,
    input logic [L2SetW-1:0] set_i,
    input logic [L2WayW-1:0] way_i,
    input logic [ BeatW-1:0] fill_data_i,
    input logic [LineBytes-1:0] fill_keep_i,

    // Line read in the previous cycle
    output logic [LineW-1:0] read_line_o,

    // W stage push
    input logic              push_i,
    input logic [L2SetW-1:0] push_set_i,
    input logic [L2WayW-1:0] push_way_i,
    input logic [ LineW-1:0] push_line_i,

    output logic [CountW-1:0] retire_count_o
);

  localparam int unsigned RamDepth = (L2Sets / L2SubBanks) * L2Ways;
  localparam int unsigned RamAddrW = L2RowW + L2WayW;
  localparam int unsigned IndexW = (RetireDepth > 1) ? $clog2(RetireDepth) : 1;
  localparam int unsigned BeatBytes = BeatW / 8;

  // Retire entries
  logic [RetireDepth-1:0] entry_valid_q;
  logic [     L2SetW-1:0] entry_set_q      [RetireDepth];
  logic [     L2WayW-1:0] entry_way_q      [RetireDepth];
  logic [      LineW-1:0] entry_line_q     [RetireDepth];

  logic                   access;
  logic [     L2SubW-1:0] access_sub;
  logic [RetireDepth-1:0] access_match;
  logic [RetireDepth-1:0] push_match;
  logic [RetireDepth-1:0] pop_candidate;
  logic                   pop;
  logic [     IndexW-1:0] pop_index;
  logic [     L2SubW-1:0] pop_sub;
  logic                   push_free_found;
  logic [     IndexW-1:0] push_free_index;
  logic                   push_hits_access;

  // Bytes of the beat that a fill leaves alone
  logic [BeatBytes-1:0] fill_keep;

  assign fill_keep = fill_half_i ? fill_keep_i[LineBytes-1:BeatBytes] : fill_keep_i[BeatBytes-1:0];

  assign access = read_i || fill_i;
  assign access_sub = set_i[L2SubW-1:0];
  assign push_hits_access = push_i && (push_set_i == set_i) && (push_way_i == way_i);

  always_comb begin
    for (int unsigned i = 0; i < RetireDepth; i++) begin
      access_match[i] = entry_valid_q[i] && (entry_set_q[i] == set_i) && (entry_way_q[i] == way_i);
      push_match[i] = entry_valid_q[i] && (entry_set_q[i] == push_set_i) &&
          (entry_way_q[i] == push_way_i);
      // An entry being coalesced into this cycle stays for a later slot.
      pop_candidate[i] = entry_valid_q[i] && !(push_i && push_match[i]) &&
          !(access && (entry_set_q[i][L2SubW-1:0] == access_sub));
    end
  end

  // Oldest slot is not tracked. Coalescing keeps one entry per line, so any
  // order of retirement leaves the array correct.
  always_comb begin
    pop = 1'b0;
    pop_index = '0;
    for (int i = RetireDepth - 1; i >= 0; i--) begin
      if (pop_candidate[i]) begin
        pop = 1'b1;
        pop_index = IndexW'(i);
      end
    end
  end

  assign pop_sub = entry_set_q[pop_index][L2SubW-1:0];

  always_comb begin
    push_free_found = 1'b0;
    push_free_index = '0;
    for (int i = RetireDepth - 1; i >= 0; i--) begin
      if (!entry_valid_q[i]) begin
        push_free_found = 1'b1;
        push_free_index = IndexW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else begin
      if (pop) entry_valid_q[pop_index] <= 1'b0;
      if (push_i && (push_match == '0)) entry_valid_q[push_free_index] <= 1'b1;
    end
  end

  // Entry payload needs no reset, entry_valid_q guards every use.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < RetireDepth; i++) begin
      if (push_i && push_match[i]) begin
        entry_line_q[i] <= push_line_i;
      end else if (fill_i && access_match[i]) begin
        for (int unsigned b = 0; b < BeatBytes; b++) begin
          if (!fill_keep[b]) begin
            entry_line_q[i][(BeatBytes*32'(fill_half_i)+b)*8+:8] <= fill_data_i[b*8+:8];
          end
        end
      end
    end
    if (push_i && (push_match == '0)) begin
      entry_set_q[push_free_index]  <= push_set_i;
      entry_way_q[push_free_index]  <= push_way_i;
      entry_line_q[push_free_index] <= push_line_i;
    end
  end

  always_comb begin
    retire_count_o = '0;
    for (int unsigned i = 0; i < RetireDepth; i++) begin
      retire_count_o = retire_count_o + CountW'(entry_valid_q[i]);
    end
  end

  // Sub-bank RAMs
  logic [BeatW-1:0] rdata[L2SubBanks][2];

  for (genvar sub = 0; sub < L2SubBanks; sub++) begin : g_sub
    logic access_here;
    logic pop_here;

    assign access_here = access && (access_sub == L2SubW'(sub));
    assign pop_here = pop && (pop_sub == L2SubW'(sub));

    for (genvar half = 0; half < 2; half++) begin : g_half
      logic                 req;
      logic                 we;
      logic [ RamAddrW-1:0] addr;
      logic [BeatBytes-1:0] byte_en;
      logic [    BeatW-1:0] wdata;

      always_comb begin
        if (access_here) begin
          req     = read_i || (fill_half_i == 1'(half));
          we      = fill_i;
          addr    = {set_i[L2SetW-1:L2SubW], way_i};
          byte_en = ~fill_keep;
          wdata   = fill_data_i;
        end else begin
          req     = pop_here;
          we      = pop_here;
          addr    = {entry_set_q[pop_index][L2SetW-1:L2SubW], entry_way_q[pop_index]};
          byte_en = '1;
          wdata   = entry_line_q[pop_index][half*BeatW+:BeatW];
        end
      end

      rz_l2_data_ram #(
          .Depth(RamDepth),
          .Width(BeatW)
      ) u_ram (
          .clk_i    (clk_i),
          .req_i    (req),
          .we_i     (we),
          .addr_i   (addr),
          .byte_en_i(byte_en),
          .wdata_i  (wdata),
          .rdata_o  (rdata[sub][half])
      );
    end
  end

  // Read result with forwarding
  logic              forward_q;
  logic [ LineW-1:0] forward_line_q;
  logic [L2SubW-1:0] read_sub_q;
  logic              forward;
  logic [ LineW-1:0] forward_line;

  always_comb begin
    forward = 1'b0;
    forward_line = push_line_i;
    if (push_hits_access) begin
      forward = 1'b1;
    end else begin
      for (int unsigned i = 0; i < RetireDepth; i++) begin
        if (access_match[i]) begin
          forward = 1'b1;
          forward_line = entry_line_q[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q  <= 1'b0;
      read_sub_q <= '0;
    end else if (read_i) begin
      forward_q  <= forward;
      read_sub_q <= access_sub;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i && forward) forward_line_q <= forward_line;
  end

  assign read_line_o = forward_q ? forward_line_q : {rdata[read_sub_q][1], rdata[read_sub_q][0]};

`ifndef SYNTHESIS
  read_or_fill_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_i && fill_i));
  push_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && (push_match == '0) |-> push_free_found);
  one_entry_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(access_match));
  fill_not_pushed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(fill_i && push_hits_access));
  pop_avoids_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && access |-> pop_sub != access_sub);
`endif

endmodule
