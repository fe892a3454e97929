// M stage register of the L2 bank. It holds the D-stage decision, writes the
// new tag and dirty rows of the set (or reads a dirty row late for a read miss
// with a dirty victim), and reports each crossbar flit's fate. The rows it
// puts out are exactly the set's rows after this access, so a same-set access
// one cycle behind takes them in place of a RAM read.
module rz_l2_row_stage
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter int unsigned TagBits = 28
) (
    input logic clk_i,
    input logic rst_ni,

    // D stage decision
    input logic                                   load_i,
    input l2_src_e                                src_i,
    input l2_req_t                                req_i,
    input logic    [   L2SetW-1:0]                set_i,
    input logic                                   retry_i,
    input logic    [   L2WayW-1:0]                way_i,
    input logic    [  TagBits-1:0]                tag_i,
    input logic                                   tag_write_i,
    input logic                                   dirty_write_i,
    input logic                                   dirty_read_i,
    input logic    [LineBytes-1:0]                new_mask_i,
    input logic    [   L2Ways-1:0][  TagBits-1:0] tag_row_i,
    input logic    [   L2Ways-1:0][LineBytes-1:0] dirty_row_i,
    input l2_rsp_e                                rsp_i,
    input logic                                   rsp_atomic_i,
    input l2_op_e                                 op_i,
    input logic                                   writes_line_i,
    input logic                                   evict_i,
    input logic                                   evict_late_i,
    input logic    [LineBytes-1:0]                evict_mask_i,
    input logic    [LineAddrW-1:0]                evict_line_i,
    input logic                                   err_pulse_i,
    input l2_det_t                                det_i,

    // M stage
    output logic                    valid_o,
    output l2_req_t                 req_o,
    output logic    [   L2SetW-1:0] set_o,
    output logic    [   L2WayW-1:0] way_o,
    output l2_rsp_e                 rsp_o,
    output logic                    rsp_atomic_o,
    output l2_op_e                  op_o,
    output logic                    writes_line_o,
    output logic                    evict_o,
    output logic                    evict_late_o,
    output logic    [LineBytes-1:0] evict_mask_o,
    output logic    [LineAddrW-1:0] evict_line_o,
    output l2_det_t                 det_o,

    // Row port
    output logic                             row_tag_write_o,
    output logic                             row_dirty_write_o,
    output logic                             row_dirty_read_o,
    output logic [L2Ways-1:0][  TagBits-1:0] row_tags_o,
    output logic [L2Ways-1:0][LineBytes-1:0] row_dirty_o,

    // Commit report
    output logic                 done_valid_o,
    output logic     [CuIdW-1:0] done_cu_o,
    output rz_lane_e             done_lane_o,
    output logic                 done_retry_o,

    // Error report
    output logic             err_valid_o,
    output logic [AddrW-1:0] err_addr_o,
    output logic [CuIdW-1:0] err_cu_o
);

  typedef logic [L2Ways-1:0][TagBits-1:0] tag_row_t;
  typedef logic [L2Ways-1:0][LineBytes-1:0] dirty_row_t;

  logic                       m_valid_q;
  logic                       m_done_q;
  l2_src_e                    m_src_q;
  logic                       m_retry_q;
  l2_req_t                    m_req_q;
  logic       [   L2SetW-1:0] m_set_q;
  logic       [   L2WayW-1:0] m_way_q;
  logic                       m_tag_write_q;
  tag_row_t                   m_tag_row_q;
  logic       [  TagBits-1:0] m_tag_q;
  logic       [   L2Ways-1:0] m_tag_ways_q;
  logic                       m_dirty_write_q;
  logic                       m_dirty_read_q;
  dirty_row_t                 m_dirty_row_q;
  logic       [LineBytes-1:0] m_new_mask_q;
  logic       [   L2Ways-1:0] m_dirty_ways_q;
  l2_rsp_e                    m_rsp_q;
  logic                       m_rsp_atomic_q;
  l2_op_e                     m_op_q;
  logic                       m_writes_line_q;
  logic                       m_evict_q;
  logic                       m_evict_late_q;
  logic       [LineBytes-1:0] m_evict_mask_q;
  logic       [LineAddrW-1:0] m_evict_line_q;
  logic                       m_err_pulse_q;
  l2_det_t                    m_det_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q       <= 1'b0;
      m_done_q        <= 1'b0;
      m_src_q         <= L2_SRC_XREQ;
      m_retry_q       <= 1'b0;
      m_set_q         <= '0;
      m_way_q         <= '0;
      m_tag_write_q   <= 1'b0;
      m_tag_ways_q    <= '0;
      m_dirty_write_q <= 1'b0;
      m_dirty_ways_q  <= '0;
      m_dirty_read_q  <= 1'b0;
      m_rsp_q         <= L2_RSP_NONE;
      m_rsp_atomic_q  <= 1'b0;
      m_op_q          <= L2_OP_NONE;
      m_writes_line_q <= 1'b0;
      m_evict_q       <= 1'b0;
      m_evict_late_q  <= 1'b0;
      m_err_pulse_q   <= 1'b0;
      m_det_q         <= '0;
    end else begin
      m_valid_q       <= load_i;
      m_done_q        <= load_i && (src_i == L2_SRC_XREQ);
      m_src_q         <= src_i;
      m_retry_q       <= retry_i;
      m_set_q         <= set_i;
      m_way_q         <= way_i;
      m_tag_write_q   <= tag_write_i;
      m_tag_ways_q    <= tag_write_i ? L2Ways'(1) << way_i : '0;
      m_dirty_write_q <= dirty_write_i;
      m_dirty_ways_q  <= dirty_write_i ? L2Ways'(1) << way_i : '0;
      m_dirty_read_q  <= dirty_read_i;
      m_rsp_q         <= rsp_i;
      m_rsp_atomic_q  <= rsp_atomic_i;
      m_op_q          <= op_i;
      m_writes_line_q <= writes_line_i;
      m_evict_q       <= evict_i;
      m_evict_late_q  <= evict_late_i;
      m_err_pulse_q   <= err_pulse_i;
      m_det_q         <= det_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      m_req_q        <= req_i;
      m_tag_row_q    <= tag_row_i;
      m_tag_q        <= tag_i;
      m_dirty_row_q  <= dirty_row_i;
      m_new_mask_q   <= new_mask_i;
      m_evict_mask_q <= evict_mask_i;
      m_evict_line_q <= evict_line_i;
    end
  end

  // Outputs
  assign valid_o = m_valid_q;
  assign req_o = m_req_q;
  assign set_o = m_set_q;
  assign way_o = m_way_q;
  assign rsp_o = m_rsp_q;
  assign rsp_atomic_o = m_rsp_atomic_q;
  assign op_o = m_op_q;
  assign writes_line_o = m_writes_line_q;
  assign evict_o = m_evict_q;
  assign evict_late_o = m_evict_late_q;
  assign evict_mask_o = m_evict_mask_q;
  assign evict_line_o = m_evict_line_q;
  assign det_o = m_det_q;

  assign row_tag_write_o = m_valid_q && m_tag_write_q;
  assign row_dirty_write_o = m_valid_q && m_dirty_write_q;
  assign row_dirty_read_o = m_valid_q && m_dirty_read_q;

  // Rows after this access. The way's new tag and mask go in here rather
  // than in D, where the way comes late out of the tag compare. The way is
  // decoded into a flop per way, because the rows reach D's tag compare
  // through its bypass and one binary way would select all 1,424 bits.
  always_comb begin
    for (int unsigned w = 0; w < L2Ways; w++) begin
      row_tags_o[w]  = m_tag_ways_q[w] ? m_tag_q : m_tag_row_q[w];
      row_dirty_o[w] = m_dirty_ways_q[w] ? m_new_mask_q : m_dirty_row_q[w];
    end
  end

  assign done_valid_o = m_done_q;
  assign done_cu_o = m_req_q.cu;
  assign done_lane_o = m_req_q.lane;
  assign done_retry_o = m_retry_q;

  assign err_valid_o = m_valid_q && m_err_pulse_q;
  assign err_addr_o = m_req_q.addr;
  assign err_cu_o = m_req_q.cu;

`ifndef SYNTHESIS
  retry_changes_nothing_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_valid_q && m_retry_q |->
      !m_tag_write_q && !m_dirty_write_q && !m_dirty_read_q && !m_writes_line_q && !m_evict_q &&
      (m_rsp_q == L2_RSP_NONE) && !m_rsp_atomic_q);
  row_write_or_read_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_valid_q |-> !(m_dirty_write_q && m_dirty_read_q));
  done_matches_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_done_q == (m_valid_q && (m_src_q == L2_SRC_XREQ)));
  ways_match_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (m_tag_ways_q == (m_tag_write_q ? L2Ways'(1) << m_way_q : '0)) &&
      (m_dirty_ways_q == (m_dirty_write_q ? L2Ways'(1) << m_way_q : '0)));
  retry_only_xreq_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_valid_q && m_retry_q |-> m_src_q == L2_SRC_XREQ);
`endif

endmodule
