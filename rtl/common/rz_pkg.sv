// Rizhao-SCC shared types and configuration
package rz_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned num_cu;
    int unsigned num_banks;
    int unsigned det_entries;
    int unsigned sync_slots;
    int unsigned xbar_depth;
    int unsigned wbq_depth;
    int unsigned addr_w;
  } rz_cfg_t;

  localparam rz_cfg_t RzDefaultCfg = '{
      num_cu: 16,
      num_banks: 8,
      det_entries: 256,
      sync_slots: 4,
      xbar_depth: 1,
      wbq_depth: 16,
      addr_w: 40
  };

  // Struct fields are sized for the largest build, so one set of types
  // serves every configuration.
  localparam int unsigned MaxCu = 16;
  localparam int unsigned MaxBanks = 8;
  localparam int unsigned CuIdW = 4;
  localparam int unsigned BankIdW = 3;
  localparam int unsigned AddrW = 40;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineW = 512;
  localparam int unsigned OffsetW = 6;
  localparam int unsigned LineAddrW = AddrW - OffsetW;
  localparam int unsigned BeatW = 256;
  localparam int unsigned WordW = 64;
  localparam int unsigned TagW = 8;
  localparam int unsigned TxnIdW = 8;
  localparam int unsigned MshrIdW = 6;
  localparam int unsigned NumMshr = 64;
  localparam int unsigned AxiIdW = 7;
  localparam int unsigned ApbAddrW = 12;

  // Request encodings
  typedef enum logic [1:0] {
    RZ_OP_LOAD   = 2'd0,
    RZ_OP_STORE  = 2'd1,
    RZ_OP_ATOMIC = 2'd2,
    RZ_OP_FENCE  = 2'd3
  } rz_op_e;

  typedef enum logic [3:0] {
    RZ_AMO_LOAD  = 4'd0,
    RZ_AMO_STORE = 4'd1,
    RZ_AMO_ADD   = 4'd2,
    RZ_AMO_SMIN  = 4'd3,
    RZ_AMO_SMAX  = 4'd4,
    RZ_AMO_UMIN  = 4'd5,
    RZ_AMO_UMAX  = 4'd6,
    RZ_AMO_XCHG  = 4'd7,
    RZ_AMO_CAS   = 4'd8
  } rz_amo_e;

  typedef enum logic [1:0] {
    RZ_ORD_RELAXED = 2'd0,
    RZ_ORD_ACQUIRE = 2'd1,
    RZ_ORD_RELEASE = 2'd2,
    RZ_ORD_ACQ_REL = 2'd3
  } rz_order_e;

  typedef enum logic [1:0] {
    RZ_SCOPE_WG     = 2'd0,
    RZ_SCOPE_AGENT  = 2'd1,
    RZ_SCOPE_SYSTEM = 2'd2,
    RZ_SCOPE_RSVD   = 2'd3
  } rz_scope_e;

  // CU load-store port
  typedef struct packed {
    rz_op_e            op;
    logic [AddrW-1:0]  addr;
    logic [LineBytes-1:0] mask;
    logic [LineW-1:0]  data;
    rz_amo_e           amo;
    logic              size64;
    logic [WordW-1:0]  operand;
    logic [WordW-1:0]  compare;
    rz_order_e         order;
    rz_scope_e         scope;
    logic [TagW-1:0]   tag;
  } rz_cu_req_t;

  typedef struct packed {
    logic [TagW-1:0]  tag;
    logic [LineW-1:0] data;
    logic             err;
  } rz_cu_rsp_t;

  // Crossbar lanes
  typedef enum logic {
    RZ_LANE_NORMAL   = 1'b0,
    RZ_LANE_RESERVED = 1'b1
  } rz_lane_e;

  localparam int unsigned NumLanes = 2;

  // Reserved request slots per (CU, bank) pair
  localparam int unsigned XreqReservedDepth = 2;

  // Request flit, L1 to bank
  typedef enum logic [2:0] {
    RZ_XREQ_READ       = 3'd0,
    RZ_XREQ_WRITE      = 3'd1,
    RZ_XREQ_ATOMIC     = 3'd2,
    RZ_XREQ_FENCE      = 3'd3,
    RZ_XREQ_DRAIN_DONE = 3'd4
  } rz_xreq_kind_e;

  // Atomic operands travel in data[63:0] (operand) and data[127:64]
  // (compare), so the flit stays one line wide.
  typedef struct packed {
    rz_xreq_kind_e        kind;
    logic [CuIdW-1:0]     cu;
    logic [TxnIdW-1:0]    id;
    logic [AddrW-1:0]     addr;
    logic [LineBytes-1:0] mask;
    logic [LineW-1:0]     data;
    rz_amo_e              amo;
    logic                 size64;
    rz_order_e            order;
    rz_scope_e            scope;
    logic                 drain;
  } rz_xreq_t;

  // Response flit, bank to L1
  typedef enum logic [2:0] {
    RZ_XRSP_READ      = 3'd0,
    RZ_XRSP_WRITE_ACK = 3'd1,
    RZ_XRSP_ATOMIC    = 3'd2,
    RZ_XRSP_FENCE     = 3'd3,
    RZ_XRSP_DRAIN_CMD = 3'd4
  } rz_xrsp_kind_e;

  typedef struct packed {
    rz_xrsp_kind_e     kind;
    logic [BankIdW-1:0] bank;
    logic [TxnIdW-1:0] id;
    logic [LineW-1:0]  data;
    logic              err;
    logic              inval;
  } rz_xrsp_t;

  // Bank to memory port
  typedef struct packed {
    logic [LineAddrW-1:0] line;
    logic [MshrIdW-1:0]   mshr;
  } rz_mem_rd_t;

  typedef struct packed {
    logic [MshrIdW-1:0] mshr;
    logic               last;
    logic [BeatW-1:0]   data;
    logic               err;
  } rz_mem_fill_t;

  typedef struct packed {
    logic [LineAddrW-1:0] line;
    logic [LineW-1:0]     data;
    logic [LineBytes-1:0] strb;
  } rz_mem_wb_t;

  // AXI4, 256-bit data
  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [AddrW-1:0]  addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
    logic [3:0]        cache;
    logic [2:0]        prot;
    logic [3:0]        qos;
  } rz_axi_ax_t;

  typedef struct packed {
    logic [BeatW-1:0]   data;
    logic [BeatW/8-1:0] strb;
    logic               last;
  } rz_axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } rz_axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [BeatW-1:0]  data;
    logic [1:0]        resp;
    logic              last;
  } rz_axi_r_t;

  typedef struct packed {
    rz_axi_ax_t aw;
    logic       aw_valid;
    rz_axi_w_t  w;
    logic       w_valid;
    logic       b_ready;
    rz_axi_ax_t ar;
    logic       ar_valid;
    logic       r_ready;
  } rz_axi_req_t;

  typedef struct packed {
    logic      aw_ready;
    logic      w_ready;
    rz_axi_b_t b;
    logic      b_valid;
    logic      ar_ready;
    rz_axi_r_t r;
    logic      r_valid;
  } rz_axi_rsp_t;

  // The RTL only tests for errors, so OKAY has readers in the testbench alone
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [1:0] AxiRespOkay = 2'b00;
  /* verilator lint_on UNUSEDPARAM */
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // APB4
  typedef struct packed {
    logic [ApbAddrW-1:0] paddr;
    logic [2:0]          pprot;
    logic                psel;
    logic                penable;
    logic                pwrite;
    logic [31:0]         pwdata;
    logic [3:0]          pstrb;
  } rz_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } rz_apb_rsp_t;

  // Helpers
  // Takes the whole configuration so callers need not pick fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned rz_num_ports(rz_cfg_t cfg);
    return (cfg.num_banks > 1) ? cfg.num_banks / 2 : 1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned rz_clog2(int unsigned value);
    return (value > 1) ? $clog2(value) : 1;
  endfunction

endpackage
