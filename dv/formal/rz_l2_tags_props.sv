// L2 tag uniqueness, bound into rz_l2_tags
module rz_l2_tags_props
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter int unsigned TagBits = 28
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             row_tag_write_i,
    input logic [L2SetW-1:0]                row_set_i,
    input logic [L2Ways-1:0][  TagBits-1:0] row_tags_i,

    input logic                   update_valid_i,
    input logic     [L2SetW-1:0]  update_set_i,
    input l2_line_t [L2Ways-1:0]  lines_q       [L2Sets]
);

  typedef logic [L2Ways-1:0][TagBits-1:0] tag_row_t;

  // Rows as the row port wrote them. A way's tag is written in M, one cycle
  // after D changed its state, so we check the set that D updated last cycle
  // against the row that M writes now, or else the set that M writes.
  tag_row_t              rows_q     [L2Sets];
  logic                  check_q;
  logic     [L2SetW-1:0] check_set_q;
  logic                  check;
  logic     [L2SetW-1:0] check_set;
  tag_row_t              tags;
  l2_line_t [L2Ways-1:0] lines;

  always_ff @(posedge clk_i) begin
    if (row_tag_write_i) rows_q[row_set_i] <= row_tags_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q     <= 1'b0;
      check_set_q <= '0;
    end else begin
      check_q     <= update_valid_i;
      check_set_q <= update_set_i;
    end
  end

  assign check = check_q || row_tag_write_i;
  assign check_set = check_q ? check_set_q : row_set_i;
  assign tags = (row_tag_write_i && (row_set_i == check_set)) ? row_tags_i : rows_q[check_set];
  assign lines = lines_q[check_set];

  // No two ways that hold a line, valid or pending, share a tag
  logic tags_unique;

  always_comb begin
    tags_unique = 1'b1;
    for (int unsigned a = 0; a < L2Ways; a++) begin
      for (int unsigned b = a + 1; b < L2Ways; b++) begin
        if ((lines[a].pending || (lines[a].state != L2_INVALID)) &&
            (lines[b].pending || (lines[b].state != L2_INVALID)) && (tags[a] == tags[b])) begin
          tags_unique = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  always_comb if (rst_ni && check) assert (tags_unique);
`else
  tags_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check |-> tags_unique);
`endif

endmodule

bind rz_l2_tags rz_l2_tags_props #(.TagBits(TagBits)) u_tags_props (.*);
