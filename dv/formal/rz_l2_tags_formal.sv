// Formal harness of rz_l2_tags, read with 8 sets of 4 ways in rz_l2_pkg
module rz_l2_tags_formal
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter int unsigned TagBits = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                   t_valid_i,
    input logic     [ L2SetW-1:0] t_set_i,
    input logic     [TagBits-1:0] t_tag_i,
    input logic     [ L2WayW-1:0] victim_i,
    input l2_line_t               alloc_line_i,
    input logic                   other_valid_i,
    input logic     [ L2SetW-1:0] other_set_i,
    input logic     [ L2WayW-1:0] other_way_i,
    input l2_line_t               other_line_i,
    input logic                   touch_i
);

  typedef logic [L2Ways-1:0][TagBits-1:0] tag_row_t;

  l2_line_t [ L2Ways-1:0]                lookup_lines;
  logic     [L2PlruW-1:0]                unused_lookup_plru;
  tag_row_t                              tag_row;
  logic     [ L2Ways-1:0][LineBytes-1:0] unused_dirty_row;
  logic     [ L2Ways-1:0][LineBytes-1:0] unused_late_dirty_row;
  logic     [L2PlruW-1:0]                unused_update_plru;
  l2_line_t [ L2Ways-1:0]                walk_lines;

  logic                   update_valid;
  logic     [ L2SetW-1:0] update_set;
  logic     [ L2WayW-1:0] update_way;
  l2_line_t               update_line;

  // D and M registers
  logic                   d_valid_q;
  logic     [ L2SetW-1:0] d_set_q;
  logic     [TagBits-1:0] d_tag_q;
  l2_line_t [ L2Ways-1:0] d_lines_q;
  logic                   m_valid_q;
  logic     [ L2SetW-1:0] m_set_q;
  tag_row_t               m_row_q;

  rz_l2_tags #(
      .TagBits(TagBits)
  ) u_tags (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .lookup_tags_i    (t_valid_i),
      .lookup_dirty_i   (1'b0),
      .lookup_set_i     (t_set_i),
      .lookup_lines_o   (lookup_lines),
      .lookup_plru_o    (unused_lookup_plru),
      .tag_row_o        (tag_row),
      .dirty_row_o      (unused_dirty_row),
      .row_tag_write_i  (m_valid_q),
      .row_dirty_write_i(1'b0),
      .row_dirty_read_i (1'b0),
      .row_set_i        (m_set_q),
      .row_tags_i       (m_row_q),
      .row_dirty_i      ('0),
      .late_dirty_row_o (unused_late_dirty_row),
      .update_valid_i   (update_valid),
      .update_touch_i   (touch_i),
      .update_set_i     (update_set),
      .update_way_i     (update_way),
      .update_line_i    (update_line),
      .update_plru_o    (unused_update_plru),
      .walk_set_i       (other_set_i),
      .walk_lines_o     (walk_lines)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb assume (rst_ni == !first_q);

  // D: hit when a way holding a line has the tag, else allocate the victim
  logic d_hit;
  logic d_alloc;

  always_comb begin
    d_hit = 1'b0;
    for (int unsigned w = 0; w < L2Ways; w++) begin
      if ((d_lines_q[w].pending || (d_lines_q[w].state != L2_INVALID)) && (tag_row[w] == d_tag_q)) begin
        d_hit = 1'b1;
      end
    end
  end

  assign d_alloc = d_valid_q && !d_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_set_q   <= '0;
      d_tag_q   <= '0;
      d_lines_q <= '0;
      m_valid_q <= 1'b0;
      m_set_q   <= '0;
      m_row_q   <= '0;
    end else begin
      d_valid_q <= t_valid_i;
      d_set_q   <= t_set_i;
      d_tag_q   <= t_tag_i;
      d_lines_q <= lookup_lines;
      m_valid_q <= d_alloc;
      m_set_q   <= d_set_q;
      m_row_q   <= tag_row;
      m_row_q[victim_i] <= d_tag_q;
    end
  end

  // The state port takes D's allocation, else a change to another set: an
  // invalidation, or a new state for a way that already holds a line
  assign update_valid = d_alloc || other_valid_i;
  assign update_set = d_alloc ? d_set_q : other_set_i;
  assign update_way = d_alloc ? victim_i : other_way_i;
  assign update_line = d_alloc ? alloc_line_i : other_line_i;

  always_comb begin
    if (d_alloc) assume (alloc_line_i.pending || (alloc_line_i.state != L2_INVALID));
    if (other_valid_i) begin
      assume (!d_alloc);
      assume (!(d_valid_q && (other_set_i == d_set_q)) && !(m_valid_q && (other_set_i == m_set_q)));
      assume (!(t_valid_i && (other_set_i == t_set_i)));
      if (other_line_i.pending || (other_line_i.state != L2_INVALID)) begin
        assume (walk_lines[other_way_i].pending || (walk_lines[other_way_i].state != L2_INVALID));
      end
    end
  end

  // T waits while its set is in D or M, and while M writes its sub-bank.
  // The harness then needs none of the bank's row bypasses.
  always_comb begin
    if (t_valid_i) begin
      assume (!(d_valid_q && (t_set_i == d_set_q)));
      assume (!(m_valid_q && (t_set_i == m_set_q)));
      assume (!(m_valid_q && (t_set_i[L2SubW-1:0] == m_set_q[L2SubW-1:0])));
    end
  end

endmodule
