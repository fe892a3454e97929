// One CU request and its response
class rz_tb_txn;
  int cu;
  int wf;
  int tag = -1;
  rz_cu_req_t req;

  string label;
  int max_latency = -1;
  int expect_err = -1;

  longint submit_cycle;
  longint offer_cycle = -1;
  longint issue_cycle;
  longint rsp_cycle;
  bit [LineW-1:0] rsp_data;
  bit rsp_err;
  bit issued;
  bit done;
  bit aborted;
  semaphore issued_sem;
  semaphore done_sem;

  function new();
    issued_sem = new(0);
    done_sem = new(0);
  endfunction

  function bit is_release();
    if (req.op != RZ_OP_ATOMIC && req.op != RZ_OP_FENCE) return 0;
    return req.order == RZ_ORD_RELEASE || req.order == RZ_ORD_ACQ_REL;
  endfunction

  function bit is_acquire();
    if (req.op != RZ_OP_ATOMIC && req.op != RZ_OP_FENCE) return 0;
    return req.order == RZ_ORD_ACQUIRE || req.order == RZ_ORD_ACQ_REL;
  endfunction

  function bit has_address();
    return req.op != RZ_OP_FENCE;
  endfunction

  function longint unsigned word();
    return req.size64 ? rsp_data[63:0] : {32'd0, rsp_data[31:0]};
  endfunction

  function string describe();
    case (req.op)
      RZ_OP_LOAD:
        return $sformatf("cu %0d wf %0d tag %0d load 0x%010h mask %016h", cu, wf, tag, req.addr,
                         req.mask);
      RZ_OP_STORE:
        return $sformatf("cu %0d wf %0d tag %0d store 0x%010h mask %016h", cu, wf, tag, req.addr,
                         req.mask);
      RZ_OP_ATOMIC:
        return $sformatf("cu %0d wf %0d tag %0d atomic amo %0d %s %s 0x%010h size %0d op %016h cmp %016h",
                         cu, wf, tag, req.amo, req.order.name(), req.scope.name(), req.addr,
                         req.size64 ? 8 : 4, req.operand, req.compare);
      default:
        return $sformatf("cu %0d wf %0d tag %0d fence %s %s", cu, wf, tag, req.order.name(),
                         req.scope.name());
    endcase
  endfunction
endclass

// Request builders. Fields that the access ignores carry random values unless
// +clean_fields is given, so the block is seen to ignore them.
function automatic rz_cu_req_t random_req();
  bit [$bits(rz_cu_req_t)-1:0] raw;
  rz_cu_req_t req;
  if (tb_clean_fields) return '0;
  for (int i = 0; i < $bits(rz_cu_req_t); i += 64) begin
    bit [63:0] chunk = rng64();
    for (int b = 0; b < 64 && i + b < $bits(rz_cu_req_t); b++) raw[i+b] = chunk[b];
  end
  req = rz_cu_req_t'(raw);
  return req;
endfunction

function automatic rz_tb_txn make_load(longint unsigned addr, bit [63:0] mask);
  rz_tb_txn t = new();
  t.req = random_req();
  t.req.op = RZ_OP_LOAD;
  t.req.addr = AddrW'(tb_clean_fields ? (addr & ~64'h3F) : ((addr & ~64'h3F) | (rng64() & 64'h3F)));
  t.req.mask = mask;
  return t;
endfunction

function automatic rz_tb_txn make_store(longint unsigned addr, bit [63:0] mask, bit [511:0] data);
  rz_tb_txn t = new();
  t.req = random_req();
  t.req.op = RZ_OP_STORE;
  t.req.addr = AddrW'(tb_clean_fields ? (addr & ~64'h3F) : ((addr & ~64'h3F) | (rng64() & 64'h3F)));
  t.req.mask = mask;
  t.req.data = data;
  return t;
endfunction

function automatic rz_tb_txn make_atomic(int amo, int order, int scope, longint unsigned addr,
                                         bit size64, longint unsigned operand,
                                         longint unsigned compare);
  rz_tb_txn t = new();
  t.req = random_req();
  t.req.op = RZ_OP_ATOMIC;
  t.req.amo = rz_amo_e'(amo);
  t.req.order = rz_order_e'(order);
  t.req.scope = rz_scope_e'(scope);
  t.req.addr = AddrW'(addr);
  t.req.size64 = size64;
  t.req.operand = operand;
  t.req.compare = compare;
  return t;
endfunction

function automatic rz_tb_txn make_fence(int order, int scope);
  rz_tb_txn t = new();
  t.req = random_req();
  t.req.op = RZ_OP_FENCE;
  t.req.order = rz_order_e'(order);
  t.req.scope = rz_scope_e'(scope);
  return t;
endfunction

function automatic bit [63:0] word_mask(longint unsigned addr, int bytes);
  bit [63:0] mask = '0;
  int offset = int'(addr & 64'h3F);
  for (int i = 0; i < bytes && offset + i < 64; i++) mask[offset+i] = 1'b1;
  return mask;
endfunction

function automatic bit [511:0] place_word(longint unsigned addr, longint unsigned value);
  bit [511:0] data = rng_line();
  int offset = int'(addr & 64'h3F);
  for (int i = 0; i < 8 && offset + i < 64; i++) data[8*(offset+i)+:8] = value[8*i+:8];
  return data;
endfunction
