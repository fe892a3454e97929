// L2 data array: four sub-banks picked by set[1:0], each two 256-bit halves
// of one-port RAM without a write mask, and the write-retire buffer. Fill
// beats are merged with the bytes their allocation saved and collect in a
// fill line per MSHR, outside the pipeline. D reads a whole line, or writes
// a whole fill line when the first target of its MSHR installs it.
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
    input logic              install_i,
    input logic [L2SetW-1:0] set_i,
    input logic [L2WayW-1:0] way_i,
    input logic [L2WayW-1:0] install_way_i,

    // Fill beat, one cycle after its query
    input logic                 beat_i,
    input logic                 beat_half_i,
    input logic [  MshrIdW-1:0] beat_index_i,
    input logic [    BeatW-1:0] beat_data_i,
    input logic [LineBytes-1:0] beat_keep_i,

    // Fill line read, as the install leaves T
    input logic               install_read_i,
    input logic [MshrIdW-1:0] install_index_i,

    // Partial line read by a merging MSHR allocation, in M
    input logic               save_i,
    input logic [MshrIdW-1:0] save_index_i,
    input logic [  LineW-1:0] save_line_i,

    // Fill beat one cycle before D
    input logic               fill_query_i,
    input logic [MshrIdW-1:0] fill_query_index_i,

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
  logic                 held;
  logic [    LineW-1:0] held_line;

  // Bytes of the beat that a fill leaves alone
  logic [BeatBytes-1:0] fill_keep;

  assign fill_keep = beat_half_i ? beat_keep_i[LineBytes-1:BeatBytes] : beat_keep_i[BeatBytes-1:0];

  // Saved partial lines. The line is written in M of the allocation and read
  // the cycle before each fill beat reaches D, which is always later because
  // the memory read leaves after the allocation.
  logic [LineW-1:0] saved_line;
  logic [BeatW-1:0] saved_beat;
  logic [BeatW-1:0] fill_beat;

  rz_ram_1r1w #(
      .Depth(NumMshr),
      .Width(LineW)
  ) u_saved_ram (
      .clk_i  (clk_i),
      .we_i   (save_i),
      .waddr_i(save_index_i),
      .wdata_i(save_line_i),
      .re_i   (fill_query_i),
      .raddr_i(fill_query_index_i),
      .rdata_o(saved_line)
  );

  assign saved_beat = beat_half_i ? saved_line[LineW-1:BeatW] : saved_line[BeatW-1:0];

  // Whole fill beat with the dirty bytes put back
  always_comb begin
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      fill_beat[b*8+:8] = fill_keep[b] ? saved_beat[b*8+:8] : beat_data_i[b*8+:8];
    end
  end

  // Fill lines, one half per RAM. The port sends one beat per cycle, so each
  // half takes at most one write per cycle and a beat never waits.
  logic [LineW-1:0] install_line;

  for (genvar half = 0; half < 2; half++) begin : g_fill_line
    rz_ram_1r1w #(
        .Depth(NumMshr),
        .Width(BeatW)
    ) u_fill_ram (
        .clk_i  (clk_i),
        .we_i   (beat_i && (beat_half_i == 1'(half))),
        .waddr_i(beat_index_i),
        .wdata_i(fill_beat),
        .re_i   (install_read_i),
        .raddr_i(install_index_i),
        .rdata_o(install_line[half*BeatW+:BeatW])
    );
  end

  assign access = read_i || install_i;
  assign access_sub = set_i[L2SubW-1:0];
  assign pop_sub = pop_set[L2SubW-1:0];

  rz_l2_retire #(
      .RetireDepth(RetireDepth)
  ) u_retire (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .access_i      (access),
      .install_i     (install_i),
      .set_i         (set_i),
      .way_i         (way_i),
      .install_way_i (install_way_i),
      .install_line_i(install_line),
      .forward_o     (forward),
      .held_o        (held),
      .held_line_o   (held_line),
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
      logic                req;
      logic                we;
      logic [RamAddrW-1:0] addr;
      logic [   BeatW-1:0] wdata;

      always_comb begin
        if (access_here) begin
          req   = 1'b1;
          we    = install_i;
          addr  = {set_i[L2SetW-1:L2SubW], way_i};
          wdata = install_line[half*BeatW+:BeatW];
        end else begin
          req   = pop_here;
          we    = pop_here;
          addr  = {pop_set[L2SetW-1:L2SubW], pop_way};
          wdata = pop_line[half*BeatW+:BeatW];
        end
      end

      rz_ram_sp #(
          .Depth(RamDepth),
          .Width(BeatW)
      ) u_ram (
          .clk_i  (clk_i),
          .req_i  (req),
          .we_i   (we),
          .addr_i (addr),
          .wdata_i(wdata),
          .rdata_o(rdata[sub][half])
      );
    end
  end

  // Read result with forwarding. An install answers its own target from
  // the fill line, which it registers like a pushed line. The pushed line is
  // registered on every read while W pushes, whether or not it is the line
  // read, so that the load enable does not wait for the way.
  logic              forward_q;
  logic [ LineW-1:0] forward_line_q;
  logic [L2SubW-1:0] read_sub_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q  <= 1'b0;
      read_sub_q <= '0;
    end else if (access) begin
      forward_q  <= forward || install_i;
      read_sub_q <= access_sub;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_i) forward_line_q <= install_line;
    else if (read_i && push_i) forward_line_q <= push_line_i;
  end

  assign read_line_o = !forward_q ? {rdata[read_sub_q][1], rdata[read_sub_q][0]} :
      (held ? held_line : forward_line_q);

`ifndef SYNTHESIS
  read_or_install_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_i && install_i));
  install_read_before_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install_i |-> $past(install_read_i));
  pop_avoids_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop && access |-> pop_sub != access_sub);
`endif

endmodule
