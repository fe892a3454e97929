// Tag and dirty-mask rows of the L2 bank, plus line state and PLRU in flops.
// Rows are one set wide and split into four sub-banks by set[1:0], so a row
// write in the M stage only blocks a lookup to the same sub-bank. The lookup
// port reads in the tag stage and its rows appear in the next cycle. The row
// port writes tags and dirty masks, or reads a dirty row late for a read miss
// that must write back a dirty victim.
module rz_l2_tags
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter int unsigned TagBits = 28
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup, tag stage
    input  logic                                  lookup_tags_i,
    input  logic                                  lookup_dirty_i,
    input  logic     [ L2SetW-1:0]                lookup_set_i,
    output l2_line_t [ L2Ways-1:0]                lookup_lines_o,
    output logic     [L2PlruW-1:0]                lookup_plru_o,
    output logic     [ L2Ways-1:0][  TagBits-1:0] tag_row_o,
    output logic     [ L2Ways-1:0][LineBytes-1:0] dirty_row_o,

    // Row port, M stage
    input  logic                             row_tag_write_i,
    input  logic                             row_dirty_write_i,
    input  logic                             row_dirty_read_i,
    input  logic [L2SetW-1:0]                row_set_i,
    input  logic [L2Ways-1:0][  TagBits-1:0] row_tags_i,
    input  logic [L2Ways-1:0][LineBytes-1:0] row_dirty_i,
    output logic [L2Ways-1:0][LineBytes-1:0] late_dirty_row_o,

    // Line state, D stage
    input  logic                   update_valid_i,
    input  logic                   update_touch_i,
    input  logic     [ L2SetW-1:0] update_set_i,
    input  logic     [ L2WayW-1:0] update_way_i,
    input  l2_line_t               update_line_i,
    output logic     [L2PlruW-1:0] update_plru_o,

    // Line state for the walk engine
    input  logic     [L2SetW-1:0] walk_set_i,
    output l2_line_t [L2Ways-1:0] walk_lines_o
);

  localparam int unsigned TagRowW = L2Ways * TagBits;
  localparam int unsigned DirtyRowW = L2Ways * LineBytes;

  logic [L2SubW-1:0] lookup_sub;
  logic [L2SubW-1:0] row_sub;
  logic [L2SubW-1:0] late_sub_q;
  logic [TagRowW-1:0] tag_rdata[L2SubBanks];
  logic [DirtyRowW-1:0] dirty_rdata[L2SubBanks];

  assign lookup_sub = lookup_set_i[L2SubW-1:0];
  assign row_sub = row_set_i[L2SubW-1:0];

  // Row RAMs
  for (genvar sub = 0; sub < L2SubBanks; sub++) begin : g_sub
    logic              tag_lookup;
    logic              tag_write;
    logic              dirty_lookup;
    logic              dirty_row_access;
    logic [L2RowW-1:0] tag_addr;
    logic [L2RowW-1:0] dirty_addr;

    assign tag_lookup = lookup_tags_i && (lookup_sub == L2SubW'(sub));
    assign tag_write = row_tag_write_i && (row_sub == L2SubW'(sub));
    assign dirty_lookup = lookup_dirty_i && (lookup_sub == L2SubW'(sub));
    assign dirty_row_access = (row_dirty_write_i || row_dirty_read_i) && (row_sub == L2SubW'(sub));
    assign tag_addr = tag_write ? row_set_i[L2SetW-1:L2SubW] : lookup_set_i[L2SetW-1:L2SubW];
    assign dirty_addr = dirty_row_access ? row_set_i[L2SetW-1:L2SubW] :
        lookup_set_i[L2SetW-1:L2SubW];

    rz_ram_sp #(
        .Depth(L2Sets / L2SubBanks),
        .Width(TagRowW)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .req_i  (tag_lookup || tag_write),
        .we_i   (tag_write),
        .addr_i (tag_addr),
        .wdata_i(row_tags_i),
        .rdata_o(tag_rdata[sub])
    );

    rz_ram_sp #(
        .Depth(L2Sets / L2SubBanks),
        .Width(DirtyRowW)
    ) u_dirty_ram (
        .clk_i  (clk_i),
        .req_i  (dirty_lookup || dirty_row_access),
        .we_i   (dirty_row_access && row_dirty_write_i),
        .addr_i (dirty_addr),
        .wdata_i(row_dirty_i),
        .rdata_o(dirty_rdata[sub])
    );

`ifndef SYNTHESIS
    tag_port_free_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(tag_lookup && tag_write));
    dirty_port_free_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(dirty_lookup && dirty_row_access));
`endif
  end

  // Row output select. Every way has its own copy of the lookup's sub-bank,
  // because one register would drive the select of all 1,424 row bits
  // through a deep buffer tree ahead of the tag compare in D. Yosys would
  // merge the copies, so each is kept.
  for (genvar way = 0; way < L2Ways; way++) begin : g_way_select
    logic [L2SubW-1:0] lookup_sub_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) lookup_sub_q <= '0;
      else if (lookup_tags_i || lookup_dirty_i) lookup_sub_q <= lookup_sub;
    end

    assign tag_row_o[way] = tag_rdata[lookup_sub_q][way*TagBits+:TagBits];
    assign dirty_row_o[way] = dirty_rdata[lookup_sub_q][way*LineBytes+:LineBytes];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) late_sub_q <= '0;
    else if (row_dirty_read_i) late_sub_q <= row_sub;
  end

  assign late_dirty_row_o = dirty_rdata[late_sub_q];

  // Line state and PLRU
  l2_line_t [L2Ways-1:0] lines_q[L2Sets];
  logic [L2PlruW-1:0] plru_q[L2Sets];
  logic [L2PlruW-1:0] plru_next;
  logic [L2WayW-1:0] unused_victim;

  rz_plru_tree #(
      .Ways(L2Ways)
  ) u_plru_update (
      .state_i    (plru_q[update_set_i]),
      .touch_way_i(update_way_i),
      .state_o    (plru_next),
      .victim_o   (unused_victim)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < L2Sets; set++) begin
        lines_q[set] <= '0;
        plru_q[set]  <= '0;
      end
    end else begin
      if (update_valid_i) lines_q[update_set_i][update_way_i] <= update_line_i;
      if (update_touch_i) plru_q[update_set_i] <= plru_next;
    end
  end

  assign update_plru_o  = plru_next;
  assign lookup_lines_o = lines_q[lookup_set_i];
  assign lookup_plru_o  = plru_q[lookup_set_i];
  assign walk_lines_o   = lines_q[walk_set_i];

`ifndef SYNTHESIS
  row_write_or_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(row_dirty_write_i && row_dirty_read_i));
`endif

endmodule
