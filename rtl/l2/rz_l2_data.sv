// L2 data array: four sub-banks interleaved by set[1:0], each two 256-bit
// halves of single-port RAM, in front of the write-retire buffer
// (rz_l2_retire). The D stage reads a whole line or writes one fill beat into
// a half, skipping the dirty bytes of a partial line that the fill completes.
// Lines waiting in the retire buffer are written to any sub-bank the D stage
// leaves idle, and reads of such a line are served from the buffer.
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
  localparam int unsigned BeatBytes = BeatW / 8;

  logic                 access;
  logic [   L2SubW-1:0] access_sub;
  logic                 pop;
  logic [   L2SetW-1:0] pop_set;
  logic [   L2WayW-1:0] pop_way;
  logic [    LineW-1:0] pop_line;
  logic [   L2SubW-1:0] pop_sub;
  logic                 forward;
  logic [    LineW-1:0] forward_line;

  // Bytes of the beat that a fill leaves alone
  logic [BeatBytes-1:0] fill_keep;

  assign fill_keep = fill_half_i ? fill_keep_i[LineBytes-1:BeatBytes] : fill_keep_i[BeatBytes-1:0];

  assign access = read_i || fill_i;
  assign access_sub = set_i[L2SubW-1:0];
  assign pop_sub = pop_set[L2SubW-1:0];

  rz_l2_retire #(
      .RetireDepth(RetireDepth)
  ) u_retire (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .access_i      (access),
      .fill_i        (fill_i),
      .fill_half_i   (fill_half_i),
      .set_i         (set_i),
      .way_i         (way_i),
      .fill_data_i   (fill_data_i),
      .fill_keep_i   (fill_keep),
      .forward_o     (forward),
      .forward_line_o(forward_line),
      .push_i        (push_i),
      .push_set_i    (push_set_i),
      .push_way_i    (push_way_i),
      .push_line_i   (push_line_i),
      .pop_o         (pop),
      .pop_set_o     (pop_set),
      .pop_way_o     (pop_way),
      .pop_line_o    (pop_line),
      .count_o       (retire_count_o)
  );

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
          addr    = {pop_set[L2SetW-1:L2SubW], pop_way};
          byte_en = '1;
          wdata   = pop_line[half*BeatW+:BeatW];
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
  pop_avoids_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && access |-> pop_sub != access_sub);
`endif

endmodule
