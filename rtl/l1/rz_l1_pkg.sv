// L1 data cache sizes and internal types
package rz_l1_pkg;
  import rz_pkg::*;

  // Array geometry
  localparam int unsigned L1Sets = 64;
  localparam int unsigned L1Ways = 4;
  localparam int unsigned SetW = 6;
  localparam int unsigned WayW = 2;
  localparam int unsigned L1TagW = LineAddrW - SetW;

  // Buffers
  localparam int unsigned WcbEntries = 16;
  localparam int unsigned WcbIdxW = 4;
  localparam int unsigned MissEntries = 32;
  localparam int unsigned MissIdxW = 5;
  localparam int unsigned MissCountW = MissIdxW + 1;
  localparam int unsigned WaiterEntries = 16;
  localparam int unsigned WaiterIdxW = 4;
  localparam int unsigned AgeW = 16;

  // Every queued descriptor names a miss entry or a WCB entry that no other
  // descriptor names, so a bank queue never holds more than both tables.
  localparam int unsigned NormalQueueDepth = MissEntries + WcbEntries;
  localparam int unsigned DrainQueueDepth = WcbEntries;

  typedef logic [LineAddrW-1:0] line_t;

  typedef enum logic [2:0] {
    WCB_FREE     = 3'd0,
    WCB_OPEN     = 3'd1,
    WCB_QUEUED_N = 3'd2,
    WCB_QUEUED_R = 3'd3,
    WCB_SENT_N   = 3'd4,
    WCB_SENT_R   = 3'd5
  } wcb_state_e;

  typedef enum logic [1:0] {
    MISS_READ   = 2'd0,
    MISS_ATOMIC = 2'd1,
    MISS_FENCE  = 2'd2
  } miss_kind_e;

  typedef enum logic [2:0] {
    MISS_FREE = 3'd0,
    MISS_WAIT = 3'd1,
    MISS_OUT  = 3'd2,
    MISS_FILL = 3'd3,
    MISS_DONE = 3'd4
  } miss_state_e;

  typedef enum logic [2:0] {
    OP_LOAD    = 3'd0,
    OP_STORE   = 3'd1,
    OP_ATOMIC  = 3'd2,
    OP_FENCE   = 3'd3,
    OP_INSTALL = 3'd4,
    OP_REPLAY  = 3'd5,
    OP_RESPOND = 3'd6
  } l1_op_e;

  // Stage-1 operation, the line data travels beside it
  typedef struct packed {
    l1_op_e              op;
    logic [AddrW-1:0]    addr;
    logic [LineBytes-1:0] mask;
    rz_amo_e             amo;
    logic                size64;
    logic [WordW-1:0]    operand;
    logic [WordW-1:0]    compare;
    rz_order_e           order;
    rz_scope_e           scope;
    logic [TagW-1:0]     tag;
    logic [WayW-1:0]     way;
    logic                err;
    logic                flash;
    logic                from_fill;
    logic                word;
    logic [MissIdxW-1:0] miss;
  } stage_t;

  // Index of the lowest set bit of up to 32 entries, zero when none is set.
  // It is a tree of 2:1 selects, five deep, because a loop that keeps the
  // last match maps to a chain as long as the vector.
  function automatic logic [4:0] lowest_set(logic [31:0] vec);
    logic        found[32];
    logic [4:0]  index[32];
    for (int unsigned position = 0; position < 32; position++) begin
      found[position] = vec[position];
      index[position] = '0;
    end
    for (int unsigned level = 0; level < 5; level++) begin
      for (int unsigned node = 0; node < (32 >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : index[2*node+1];
        index[node][level] = !found[2*node];
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return found[0] ? index[0] : '0;
  endfunction

  function automatic logic has_acquire(rz_order_e order);
    return (order == RZ_ORD_ACQUIRE) || (order == RZ_ORD_ACQ_REL);
  endfunction

  function automatic logic has_release(rz_order_e order);
    return (order == RZ_ORD_RELEASE) || (order == RZ_ORD_ACQ_REL);
  endfunction

  // Miss entry fields, written at allocation. The drain and fence flags
  // clear as their steps finish, and a held system acquire keeps its old
  // value in operand.
  typedef struct packed {
    miss_kind_e       kind;
    logic [AddrW-1:0] addr;
    logic [TagW-1:0]  tag;
    rz_amo_e          amo;
    logic             size64;
    logic [WordW-1:0] operand;
    logic [WordW-1:0] compare;
    rz_order_e        order;
    rz_scope_e        scope;
    logic             wait_drain;
    logic             needs_slot;
    logic             bank_part;
    logic             release_fence;
    logic             acquire_fence;
  } miss_entry_t;

  // Bank queue descriptor: an optional WCB line to send first, then an
  // optional request from the miss table
  typedef struct packed {
    logic                write_valid;
    logic [WcbIdxW-1:0]  wcb_idx;
    logic                req_valid;
    logic [MissIdxW-1:0] miss_idx;
  } issue_desc_t;

  // Fill buffer record of a read or atomic response. The set of the miss
  // entry's line is looked up once, at the push.
  typedef struct packed {
    logic                atomic;
    logic [MissIdxW-1:0] miss_idx;
    logic [SetW-1:0]     set;
    logic                err;
    logic                inval;
  } fill_rec_t;

endpackage
