// L2 bank geometry, line state and the internal request record
package rz_l2_pkg;
  import rz_pkg::*;

  // Geometry
  localparam int unsigned L2Ways = 16;
  localparam int unsigned L2WayW = 4;
  localparam int unsigned L2Sets = 64;
  localparam int unsigned L2SetW = 6;
  localparam int unsigned L2SubBanks = 4;
  localparam int unsigned L2SubW = 2;
  localparam int unsigned L2RowW = L2SetW - L2SubW;
  localparam int unsigned L2PlruW = L2Ways - 1;

  // Target list slots per MSHR
  localparam int unsigned L2Targets = 4;
  localparam int unsigned L2SlotW = 2;
  localparam int unsigned L2CountW = 3;

  // Longest wait of a walk on one way, for the assertions. It is one MSHR:
  // its fill, taken to end within L2FillCycles of the allocation, and its
  // replays behind at most every other target, with slack for a full
  // response queue.
  localparam int unsigned L2FillCycles = 1024;
  localparam int unsigned L2WayWaitCycles = L2FillCycles + 2 * NumMshr * L2Targets;

  // A partial line holds only its dirty bytes. Full lines are clean or dirty.
  typedef enum logic [1:0] {
    L2_INVALID = 2'd0,
    L2_PARTIAL = 2'd1,
    L2_CLEAN   = 2'd2,
    L2_DIRTY   = 2'd3
  } l2_state_e;

  // pending marks a way reserved by an active MSHR
  typedef struct packed {
    logic      pending;
    l2_state_e state;
  } l2_line_t;

  // Walk visits and finishes come from the walk engine
  typedef enum logic [2:0] {
    L2_SRC_XREQ   = 3'd0,
    L2_SRC_REPLAY = 3'd1,
    L2_SRC_WALK   = 3'd3,
    L2_SRC_FINISH = 3'd4
  } l2_src_e;

  // Response made in the M stage
  typedef enum logic [2:0] {
    L2_RSP_NONE       = 3'd0,
    L2_RSP_READ       = 3'd1,
    L2_RSP_WRITE_ACK  = 3'd2,
    L2_RSP_FENCE      = 3'd3,
    L2_RSP_READ_ERR   = 3'd4,
    L2_RSP_ATOMIC_ERR = 3'd5,
    L2_RSP_PARKED     = 3'd6
  } l2_rsp_e;

  // Work for the A stage
  typedef enum logic [1:0] {
    L2_OP_NONE   = 2'd0,
    L2_OP_MERGE  = 2'd1,
    L2_OP_ATOMIC = 2'd2
  } l2_op_e;

  // One request as it moves down the pipeline and sits in a target list
  typedef struct packed {
    rz_xreq_kind_e        kind;
    logic [CuIdW-1:0]     cu;
    rz_lane_e             lane;
    logic [TxnIdW-1:0]    id;
    logic [AddrW-1:0]     addr;
    logic [LineBytes-1:0] mask;
    logic [LineW-1:0]     data;
    rz_amo_e              amo;
    logic                 size64;
    rz_order_e            order;
    rz_scope_e            scope;
  } l2_req_t;

  // Promotion buffer entries, enough for MaxCu CUs with four sync slots each
  localparam int unsigned L2DetSlotW = 6;

  // Detector outcome of an access, carried from D to the stage that answers
  typedef struct packed {
    logic                  park;
    logic [L2DetSlotW-1:0] slot;
    logic                  inval;
  } l2_det_t;

  // Bytes of the word at addr[5:2] (4 bytes) or addr[5:3] (8 bytes)
  function automatic logic [LineBytes-1:0] l2_word_mask(logic [OffsetW-1:2] word, logic size64);
    logic [LineBytes-1:0] mask;
    if (size64) mask = LineBytes'(8'hff) << {word[5:3], 3'b000};
    else mask = LineBytes'(4'hf) << {word, 2'b00};
    return mask;
  endfunction

  // Known opcode and natural alignment, from addr[2:0]
  function automatic logic l2_amo_legal(rz_amo_e amo, logic size64, logic [2:0] low);
    logic known;
    logic aligned;
    known   = (4'(amo) <= 4'(RZ_AMO_CAS));
    aligned = size64 ? (low == 3'd0) : (low[1:0] == 2'd0);
    return known && aligned;
  endfunction

  function automatic logic l2_state_dirty(l2_state_e state);
    return (state == L2_PARTIAL) || (state == L2_DIRTY);
  endfunction

  // Scope 3 is reserved and handled as system
  function automatic logic l2_scope_system(rz_scope_e scope);
    return (scope == RZ_SCOPE_SYSTEM) || (scope == RZ_SCOPE_RSVD);
  endfunction

  function automatic logic l2_order_acquire(rz_order_e order);
    return (order == RZ_ORD_ACQUIRE) || (order == RZ_ORD_ACQ_REL);
  endfunction

  function automatic logic l2_order_release(rz_order_e order);
    return (order == RZ_ORD_RELEASE) || (order == RZ_ORD_ACQ_REL);
  endfunction

  function automatic logic l2_state_full(l2_state_e state);
    return (state == L2_CLEAN) || (state == L2_DIRTY);
  endfunction

endpackage
