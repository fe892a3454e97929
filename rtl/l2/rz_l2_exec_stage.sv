// Back end of the L2 bank pipeline: M-stage responses, the A stage with the
// atomic unit and write merge, and the W stage that hands merged lines to the
// retire buffer. The line read for an M-stage access is replaced by a newer
// copy of the same way still in A or W, so same-line writes and atomics can
// follow each other every cycle. Responses the detector parks are not pushed,
// and a parked atomic hands its old value to the detector from A instead.
module rz_l2_exec_stage
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter type xrsp_t = rz_xrsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [BankIdW-1:0] bank_index_i,

    // M stage
    input logic                                   m_valid_i,
    input l2_req_t                                m_req_i,
    input logic    [   L2SetW-1:0]                m_set_i,
    input logic    [   L2WayW-1:0]                m_way_i,
    input l2_rsp_e                                m_rsp_i,
    input logic                                   m_rsp_atomic_i,
    input l2_op_e                                 m_op_i,
    input logic                                   m_writes_line_i,
    input logic                                   m_evict_i,
    input logic                                   m_evict_late_i,
    input logic    [LineBytes-1:0]                m_evict_mask_i,
    input logic    [LineAddrW-1:0]                m_evict_line_i,
    input logic    [    LineW-1:0]                read_line_i,
    input logic    [   L2Ways-1:0][LineBytes-1:0] late_dirty_row_i,
    input l2_det_t                                m_det_i,

    // Newest copy of the M-stage way
    output logic [LineW-1:0] m_line_o,

    // Responses, the M stage's and the older A stage's
    output logic              m_rsp_valid_o,
    output xrsp_t             m_rsp_o,
    output logic              a_rsp_valid_o,
    output logic  [CuIdW-1:0] a_rsp_cu_o,
    output xrsp_t             a_rsp_o,
    output logic              a_writer_o,

    // Old value of a system-scope atomic, held until its write-through ends
    output logic             park_valid_o,
    output logic [WordW-1:0] park_old_o,

    // Old value of an atomic whose response the detector parked
    output logic                  det_park_valid_o,
    output logic [L2DetSlotW-1:0] det_park_slot_o,
    output logic [     WordW-1:0] det_park_data_o,

    // Write-back of a victim
    output logic                 wb_push_o,
    output logic [LineAddrW-1:0] wb_line_o,
    output logic [    LineW-1:0] wb_data_o,
    output logic [LineBytes-1:0] wb_strb_o,

    // W stage
    output logic              w_valid_o,
    output logic [L2SetW-1:0] w_set_o,
    output logic [L2WayW-1:0] w_way_o,
    output logic [ LineW-1:0] w_line_o
);

  localparam int unsigned Dwords = LineW / WordW;
  localparam int unsigned DwordW = $clog2(Dwords);

  // A and W stage registers
  logic                    a_valid_q;
  l2_req_t                 a_req_q;
  logic    [    LineW-1:0] a_line_q;
  logic    [   L2SetW-1:0] a_set_q;
  logic    [   L2WayW-1:0] a_way_q;
  l2_op_e                  a_op_q;
  logic                    a_rsp_atomic_q;
  logic                    a_writes_line_q;
  logic                    a_evict_q;
  logic                    a_evict_late_q;
  logic    [LineBytes-1:0] a_evict_mask_q;
  logic    [LineAddrW-1:0] a_evict_line_q;
  l2_det_t                 a_det_q;
  logic                    a_handover_q;
  logic    [    WordW-1:0] a_word_q;
  logic    [   Dwords-1:0] a_slot_q;

  logic                    w_valid_q;
  logic    [   L2SetW-1:0] w_set_q;
  logic    [   L2WayW-1:0] w_way_q;
  logic    [    LineW-1:0] w_line_q;

  logic    [    LineW-1:0] new_line;
  logic    [    WordW-1:0] atomic_word;
  logic                    a_atomic;

  assign a_atomic = (a_op_q == L2_OP_ATOMIC);

  // Newest copy of the M-stage way. The atomic's new word comes out of the
  // adder late in the cycle, so it goes in last, over everything else.
  logic              a_forward;
  logic              w_forward;
  logic              atomic_forward;
  logic [ LineW-1:0] stored_line;
  logic [ LineW-1:0] base_line;
  logic [ LineW-1:0] m_line;
  logic [DwordW-1:0] m_dword;
  logic [ WordW-1:0] m_word;
  logic [ LineW-1:0] merged_line;

  assign a_forward = a_valid_q && a_writes_line_q && (a_set_q == m_set_i) && (a_way_q == m_way_i);
  assign w_forward = w_valid_q && (w_set_q == m_set_i) && (w_way_q == m_way_i);
  assign atomic_forward = a_forward && a_atomic;
  assign stored_line = w_forward ? w_line_q : read_line_i;
  assign base_line = !a_forward ? stored_line : (a_atomic ? a_line_q : merged_line);

  always_comb begin
    for (int unsigned i = 0; i < Dwords; i++) begin
      m_line[i*WordW+:WordW] = (atomic_forward && a_slot_q[i]) ? atomic_word :
          base_line[i*WordW+:WordW];
    end
  end

  assign m_line_o = m_line;

  // Word of an atomic, picked in M
  assign m_dword = m_req_i.addr[OffsetW-1:3];
  assign m_word = (atomic_forward && a_slot_q[m_dword]) ? atomic_word :
      base_line[m_dword*WordW+:WordW];

  // Responses made in M
  always_comb begin
    m_rsp_o       = '0;
    m_rsp_o.bank  = bank_index_i;
    m_rsp_o.id    = m_req_i.id;
    m_rsp_o.inval = 1'b0;
    unique case (m_rsp_i)
      L2_RSP_READ: begin
        m_rsp_o.kind = RZ_XRSP_READ;
        m_rsp_o.data = stored_line;
      end
      L2_RSP_READ_ERR: begin
        m_rsp_o.kind = RZ_XRSP_READ;
        m_rsp_o.err  = 1'b1;
      end
      L2_RSP_WRITE_ACK: m_rsp_o.kind = RZ_XRSP_WRITE_ACK;
      L2_RSP_FENCE: begin
        m_rsp_o.kind  = RZ_XRSP_FENCE;
        m_rsp_o.inval = m_det_i.inval;
      end
      L2_RSP_ATOMIC_ERR: begin
        m_rsp_o.kind  = RZ_XRSP_ATOMIC;
        m_rsp_o.err   = 1'b1;
        m_rsp_o.inval = l2_order_acquire(m_req_i.order);
      end
      L2_RSP_PARKED: begin
        if (m_req_i.kind == RZ_XREQ_ATOMIC) begin
          m_rsp_o.kind = RZ_XRSP_ATOMIC;
          m_rsp_o.data[WordW-1:0] = m_req_i.data[WordW-1:0];
        end else begin
          m_rsp_o.kind = RZ_XRSP_FENCE;
        end
        m_rsp_o.inval = m_det_i.inval;
      end
      default: m_rsp_o.kind = RZ_XRSP_READ;
    endcase
  end

  assign m_rsp_valid_o = m_valid_i && (m_rsp_i != L2_RSP_NONE) && !m_det_i.park;

  // A system-scope atomic answered by the walk engine goes on to A when its
  // response is parked, so old values reach the detector from one stage.
  logic m_handover;

  assign m_handover = m_valid_i && (m_rsp_i == L2_RSP_PARKED) && m_det_i.park &&
      (m_req_i.kind == RZ_XREQ_ATOMIC);

  // A stage register. The atomic response's push into the response queue
  // is decided here in M, so that it starts at a flop of its own rather than
  // at the buffer tree of a_valid_q.
  logic a_rsp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q       <= 1'b0;
      a_rsp_valid_q   <= 1'b0;
      a_set_q         <= '0;
      a_way_q         <= '0;
      a_op_q          <= L2_OP_NONE;
      a_rsp_atomic_q  <= 1'b0;
      a_writes_line_q <= 1'b0;
      a_evict_q       <= 1'b0;
      a_evict_late_q  <= 1'b0;
      a_det_q         <= '0;
      a_handover_q    <= 1'b0;
    end else begin
      a_valid_q       <= m_valid_i && ((m_op_i != L2_OP_NONE) || m_evict_i || m_handover);
      a_rsp_valid_q   <= m_valid_i && ((m_op_i != L2_OP_NONE) || m_evict_i || m_handover) &&
          m_rsp_atomic_i && !l2_scope_system(m_req_i.scope) && !m_det_i.park;
      a_set_q         <= m_set_i;
      a_way_q         <= m_way_i;
      a_op_q          <= m_op_i;
      a_rsp_atomic_q  <= m_rsp_atomic_i;
      a_writes_line_q <= m_writes_line_i;
      a_evict_q       <= m_evict_i;
      a_evict_late_q  <= m_evict_late_i;
      a_det_q         <= m_det_i;
      a_handover_q    <= m_handover;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_valid_i) begin
      a_req_q        <= m_req_i;
      a_line_q       <= m_line;
      a_evict_mask_q <= m_evict_mask_i;
      a_evict_line_q <= m_evict_line_i;
      a_word_q       <= m_word;
      a_slot_q       <= Dwords'(1) << m_dword;
    end
  end

  // Atomic unit and write merge. The unit gets a line of one word, the one
  // picked in M, so it has no word select of its own and its adder starts at
  // a flop.
  logic [LineW-1:0] atomic_line;
  logic [WordW-1:0] atomic_old;

  rz_l2_atomic u_atomic (
      .amo_i    (a_req_q.amo),
      .size64_i (a_req_q.size64),
      .offset_i (OffsetW'(a_req_q.addr[2:0])),
      .operand_i(a_req_q.data[WordW-1:0]),
      .compare_i(a_req_q.data[2*WordW-1:WordW]),
      .line_i   (LineW'(a_word_q)),
      .line_o   (atomic_line),
      .old_o    (atomic_old)
  );

  assign atomic_word = atomic_line[WordW-1:0];

  always_comb begin
    for (int unsigned b = 0; b < LineBytes; b++) begin
      merged_line[b*8+:8] = a_req_q.mask[b] ? a_req_q.data[b*8+:8] : a_line_q[b*8+:8];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Dwords; i++) begin
      if (a_atomic) begin
        new_line[i*WordW+:WordW] = a_slot_q[i] ? atomic_word : a_line_q[i*WordW+:WordW];
      end else begin
        new_line[i*WordW+:WordW] = merged_line[i*WordW+:WordW];
      end
    end
  end

  // Atomic responses, every opcode returns the old word
  always_comb begin
    a_rsp_o                 = '0;
    a_rsp_o.kind            = RZ_XRSP_ATOMIC;
    a_rsp_o.bank            = bank_index_i;
    a_rsp_o.id              = a_req_q.id;
    a_rsp_o.inval           = a_det_q.inval;
    a_rsp_o.data[WordW-1:0] = atomic_old;
  end

  logic a_system;

  assign a_system = l2_scope_system(a_req_q.scope);
  assign a_rsp_valid_o = a_rsp_valid_q;
  assign park_valid_o = a_valid_q && a_rsp_atomic_q && a_system;

  // Parked atomics. A system-scope one was performed earlier and carries its
  // old value in the request.
  assign det_park_valid_o = a_valid_q && a_det_q.park &&
      ((a_rsp_atomic_q && !a_system) || a_handover_q);
  assign det_park_slot_o = a_det_q.slot;
  assign det_park_data_o = a_handover_q ? a_req_q.data[WordW-1:0] : atomic_old;
  assign park_old_o = atomic_old;
  assign a_rsp_cu_o = a_req_q.cu;
  assign a_writer_o = a_valid_q && a_writes_line_q;

  // Victim write-back
  assign wb_push_o = a_valid_q && a_evict_q;
  assign wb_line_o = a_evict_line_q;
  assign wb_data_o = a_line_q;
  assign wb_strb_o = a_evict_late_q ? late_dirty_row_i[a_way_q] : a_evict_mask_q;

  // W stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_set_q   <= '0;
      w_way_q   <= '0;
    end else begin
      w_valid_q <= a_valid_q && a_writes_line_q;
      w_set_q   <= a_set_q;
      w_way_q   <= a_way_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_valid_q) w_line_q <= new_line;
  end

  assign w_valid_o = w_valid_q;
  assign w_set_o   = w_set_q;
  assign w_way_o   = w_way_q;
  assign w_line_o  = w_line_q;

  logic unused_req;
  assign unused_req = ^{a_req_q.kind, a_req_q.lane, a_req_q.order};

  // Only the first word of the atomic unit's line carries anything
  logic unused_atomic_line;
  assign unused_atomic_line = ^atomic_line[LineW-1:WordW];

`ifndef SYNTHESIS
  // The tag stage keeps reads one cycle behind a same-set writer
  read_not_from_atomic_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_valid_i && (m_rsp_i == L2_RSP_READ) |-> !a_forward);
  writer_has_op_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && a_writes_line_q |-> a_op_q != L2_OP_NONE);
  rsp_valid_registered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_rsp_valid_q == (a_valid_q && a_rsp_atomic_q && !a_system && !a_det_q.park));
  parked_not_pushed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      det_park_valid_o |-> !a_rsp_valid_o && !park_valid_o);
  handover_no_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && a_handover_q |-> (a_op_q == L2_OP_NONE) && !a_writes_line_q && !a_evict_q);
  word_matches_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q |-> (a_slot_q == (Dwords'(1) << a_req_q.addr[OffsetW-1:3])) &&
      (a_word_q == a_line_q[a_req_q.addr[OffsetW-1:3]*WordW+:WordW]));
  // The atomic unit's prefix adder against a plain add
  logic [WordW-1:0] add_word;

  always_comb begin
    add_word = a_word_q + a_req_q.data[WordW-1:0];
    if (!a_req_q.size64) begin
      add_word = a_word_q;
      if (a_req_q.addr[2]) begin
        add_word[WordW-1:WordW/2] = a_word_q[WordW-1:WordW/2] + a_req_q.data[WordW/2-1:0];
      end else begin
        add_word[WordW/2-1:0] = a_word_q[WordW/2-1:0] + a_req_q.data[WordW/2-1:0];
      end
    end
  end

  atomic_add_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      a_valid_q && a_atomic && (a_req_q.amo == RZ_AMO_ADD) |-> atomic_word == add_word);
  one_response_kind_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_valid_i && m_rsp_atomic_i |-> m_rsp_i == L2_RSP_NONE);
`endif

endmodule
