-- Scope promotion, message level: L1 write-combining buffer and drain engine,
-- crossbar lanes with sender credits, detector slices and promotion buffers,
-- one bank step per access.

const
  NUM_SCENARIOS : 8;
  -- selected by dv/murphi/model.mk; 0 checks FIRST_SCENARIO to LAST_SCENARIO
  -- in one run
  SCENARIO : 0;
  FIRST_SCENARIO : 1;
  LAST_SCENARIO : NUM_SCENARIOS;
  -- review case 1: pending and writer masks per 4-byte half
  FIX_HALF_MASKS : true;
  -- review case 3: an agent or system release never clears a pending bit
  FIX_AGENT_KEEPS_PENDING : true;
  -- review case 5 (performance): a per-CU seen bit per entry half skips the
  -- invalidate once the CU has been invalidated and no other CU wrote since
  FIX_SEEN_BIT : true;

  NUM_CU : 3;
  NUM_WF : 2;
  NUM_BANKS : 2;
  SYNC_SLOTS : 1;
  MISS_ENTRIES : 2;
  -- normal-lane credits per pair (xbar_depth), one credit per reserved lane
  LANE_DEPTH : 1;
  -- L1 normal queue per bank and bank response queue per CU, lane included
  REQ_QUEUE : 4;
  RESP_QUEUE : 4;
  MAX_VERSION : 2;
  MAX_PC : 4;
  PROMO_ENTRIES : 3;  -- NUM_CU x SYNC_SLOTS

  -- sync word placement
  LAYOUT_SPLIT : 0;     -- A in bank 0, B in bank 1, one 8-byte word each
  LAYOUT_SAME_WORD : 1; -- A and B are the two halves of one 8-byte word in bank 0
  LAYOUT_SAME_SET : 2;  -- A and B are two 8-byte words in bank 0, one detector way
  DATA_BANK : 1;

type
  cu_t : 0..NUM_CU-1;
  wf_t : 0..NUM_WF-1;
  bank_t : 0..NUM_BANKS-1;
  word_t : 0..1;
  key_t : 0..1;
  half_t : 0..1;
  version_t : 0..MAX_VERSION;
  line_t : array [cu_t] of version_t;
  pc_t : 0..MAX_PC;
  miss_t : scalarset(MISS_ENTRIES);
  promo_t : scalarset(PROMO_ENTRIES);
  epoch_t : 0..1;
  kind_t : 0..3;

  op_t : enum { OP_END, OP_STORE, OP_LOAD, OP_RELEASE, OP_ACQUIRE, OP_RELAXED,
                OP_FENCE_REL, OP_FENCE_ACQ };
  order_t : enum { ORD_RELAXED, ORD_ACQUIRE, ORD_RELEASE, ORD_ACQ_REL };
  aop_t : enum { AOP_LOAD, AOP_STORE, AOP_RMW };
  scope_t : enum { SCOPE_WG, SCOPE_AGENT };
  wait_t : enum { WAIT_NONE, WAIT_CURRENT, WAIT_FRESH };
  thread_state_t : enum { TH_READY, TH_WAIT, TH_HELD, TH_DONE };
  held_t : enum { HELD_NONE, HELD_PENDING, HELD_COVERED, HELD_GO };
  drain_line_t : enum { DL_NONE, DL_UNSENT, DL_FLIGHT };

  -- program step; k0..k3 are the kinds the checker may pick
  --   release: 0 wg store, 1 wg rmw, 2 agent store, 3 agent rmw
  --   acquire: 0 wg load, 1 wg acq_rel rmw, 2 agent load
  --   relaxed: 0 load, 1 store, 2 rmw
  instr_t : record
    op : op_t;
    word : word_t;
    k0 : boolean;
    k1 : boolean;
    k2 : boolean;
    k3 : boolean;
  end;

  req_kind_t : enum { RQ_WRITE, RQ_READ, RQ_ATOMIC, RQ_FENCE, RQ_DONE };
  req_t : record
    kind : req_kind_t;
    wf : wf_t;
    epoch : epoch_t;
    drain : boolean;
    data : version_t;
    miss : miss_t;
    word : word_t;
    aop : aop_t;
    order : order_t;
    scope : scope_t;
  end;

  rsp_kind_t : enum { RS_ACK, RS_DATA, RS_ATOMIC, RS_FENCE };
  rsp_t : record
    kind : rsp_kind_t;
    epoch : epoch_t;
    drain : boolean;
    reserved : boolean;
    miss : miss_t;
    line : line_t;
    wf : wf_t;
    inval : boolean;
  end;

  -- entries below sent have left the sender, each holding a credit
  req_lane_t : record
    count : 0..REQ_QUEUE;
    sent : 0..LANE_DEPTH;
    q : array [0..REQ_QUEUE-1] of req_t;
  end;

  rsp_lane_t : record
    count : 0..RESP_QUEUE;
    sent : 0..LANE_DEPTH;
    q : array [0..RESP_QUEUE-1] of rsp_t;
  end;

  credit_t : record
    normal : 0..LANE_DEPTH;
    normal_back : 0..LANE_DEPTH;
    reserved : boolean;
    reserved_back : boolean;
  end;

  miss_entry_t : record
    busy : boolean;
    no_install : boolean;
    waiter : array [wf_t] of boolean;
  end;

  l1_t : record
    valid : boolean;
    data : line_t;
    wcb_valid : boolean;
    wcb_snap : boolean;
    wcb_data : version_t;
    miss : array [miss_t] of miss_entry_t;
    normal_out : 0..REQ_QUEUE+RESP_QUEUE;
    reserved_out : 0..2;
    writes_out : array [epoch_t] of 0..REQ_QUEUE+RESP_QUEUE;
    epoch : epoch_t;
    draining : boolean;
    drain_line : drain_line_t;
    cmd_pending : array [bank_t] of boolean;
    cmd_covered : array [bank_t] of boolean;
    done_owed : array [bank_t] of boolean;
    held : array [wf_t] of held_t;
    slots : 0..SYNC_SLOTS;
  end;

  thread_t : record
    state : thread_state_t;
    pc : pc_t;
    instr : instr_t;
    word : word_t;
    aop : aop_t;
    order : order_t;
    scope : scope_t;
    fence_wait : array [bank_t] of boolean;
    -- ghosts: happens-before vector, vector at the last release fence,
    -- vectors read by relaxed atomics, vector read by the atomic in flight
    hb : line_t;
    fence_hb : line_t;
    relaxed_hb : line_t;
    read_hb : line_t;
  end;

  det_entry_t : record
    valid : boolean;
    key : key_t;
    pending : array [half_t] of array [cu_t] of boolean;
    writer : array [half_t] of array [cu_t] of boolean;
    seen : array [half_t] of array [cu_t] of boolean;
  end;

  waits_t : array [cu_t] of wait_t;

  promo_entry_t : record
    valid : boolean;
    cu : cu_t;
    wf : wf_t;
    fence : boolean;
    inval : boolean;
    seen_half : half_t;    -- sets the seen bit when it leaves, unless undefined
    wait : waits_t;
  end;

var
  scenario : 1..NUM_SCENARIOS;
  thread : array [cu_t] of array [wf_t] of thread_t;
  l1 : array [cu_t] of l1_t;
  req_normal : array [cu_t] of array [bank_t] of req_lane_t;
  req_reserved : array [cu_t] of array [bank_t] of req_t;
  req_reserved_valid : array [cu_t] of array [bank_t] of boolean;
  req_credit : array [cu_t] of array [bank_t] of credit_t;
  rsp_normal : array [bank_t] of array [cu_t] of rsp_lane_t;
  cmd_ready : array [bank_t] of array [cu_t] of boolean;
  cmd_slot : array [bank_t] of array [cu_t] of boolean;
  rsp_credit : array [bank_t] of array [cu_t] of credit_t;

  det : array [bank_t] of det_entry_t;
  cmd_out : array [bank_t] of array [cu_t] of boolean;
  rel_after : array [bank_t] of array [cu_t] of boolean;
  evict_wait : array [bank_t] of array [cu_t] of wait_t;
  promo : array [bank_t] of array [promo_t] of promo_entry_t;

  l2_data : line_t;
  -- ghosts: next store version per CU slot, release-sequence vector per word
  next_version : line_t;
  sync_hb : array [word_t] of line_t;

---------------------------------------------------------------------------
-- scenarios

function layout() : 0..2;
begin
  if scenario = 2 then return LAYOUT_SAME_WORD;
  elsif scenario = 4 then return LAYOUT_SAME_SET;
  else return LAYOUT_SPLIT;
  endif;
end;

function word_bank(w : word_t) : bank_t;
begin
  if layout() = LAYOUT_SPLIT then return w; else return 0; endif;
end;

function word_key(w : word_t) : key_t;
begin
  if layout() = LAYOUT_SAME_WORD then return 0; else return w; endif;
end;

function word_half(w : word_t) : half_t;
begin
  if !FIX_HALF_MASKS then return 0;
  elsif layout() = LAYOUT_SAME_WORD then return w;
  else return 0;
  endif;
end;

procedure set_instr(var i : instr_t; op : op_t; w : word_t;
                    a : boolean; b : boolean; c : boolean; d : boolean);
begin
  i.op := op; i.word := w; i.k0 := a; i.k1 := b; i.k2 := c; i.k3 := d;
end;

-- CU 0 is the consumer X, CU 1 the releaser Y, CU 2 the third CU Z
function program(c : cu_t; w : wf_t; pc : pc_t) : instr_t;
var i : instr_t;
begin
  set_instr(i, OP_END, 0, false, false, false, false);

  -- 1: message passing on a wg flag with every release kind, and an
  -- acquire by a second wavefront of the releasing CU (never promoted)
  if scenario = 1 then
    if c = 1 & w = 0 then
      if pc = 0 then set_instr(i, OP_STORE, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_RELEASE, 0, true, true, true, true);
      endif;
    elsif c = 1 & w = 1 then
      if pc = 0 then set_instr(i, OP_ACQUIRE, 0, true, false, false, false);
      elsif pc = 1 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    elsif c = 0 & w = 0 then
      if pc = 0 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_ACQUIRE, 0, true, true, true, false);
      elsif pc = 2 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    endif;

  -- 2: review case 1, flags A and B in one 8-byte word
  elsif scenario = 2 then
    if c = 1 & w = 0 then
      if pc = 0 then set_instr(i, OP_STORE, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_RELEASE, 1, true, true, false, false);
      endif;
    elsif c = 0 & w = 0 then
      if pc = 0 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_RELEASE, 0, true, true, false, false);
      elsif pc = 2 then set_instr(i, OP_ACQUIRE, 1, true, true, false, false);
      elsif pc = 3 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    elsif c = 2 & w = 0 then
      if pc = 0 then set_instr(i, OP_RELEASE, 0, true, false, false, false);
      endif;
    endif;

  -- 3: review case 3, agent release and wg release from two wavefronts of Y
  elsif scenario = 3 then
    if c = 1 & w = 0 then
      if pc = 0 then set_instr(i, OP_RELEASE, 0, false, false, true, true);
      endif;
    elsif c = 1 & w = 1 then
      if pc = 0 then set_instr(i, OP_STORE, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_RELEASE, 0, true, true, false, false);
      endif;
    elsif c = 0 & w = 0 then
      if pc = 0 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_ACQUIRE, 0, true, true, false, false);
      elsif pc = 2 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    endif;

  -- 4: detector eviction racing an acquire to the evicted entry
  elsif scenario = 4 then
    if c = 1 & w = 0 then
      if pc = 0 then set_instr(i, OP_STORE, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_RELEASE, 0, true, true, false, false);
      endif;
    elsif c = 2 & w = 0 then
      if pc = 0 then set_instr(i, OP_RELEASE, 1, true, true, false, false);
      endif;
    elsif c = 0 & w = 0 then
      if pc = 0 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_ACQUIRE, 0, true, false, false, false);
      elsif pc = 2 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    elsif c = 0 & w = 1 then
      if pc = 0 then set_instr(i, OP_RELAXED, 0, true, false, false, false);
      elsif pc = 1 then set_instr(i, OP_FENCE_ACQ, 0, false, false, false, false);
      elsif pc = 2 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    endif;

  -- 5: two banks order drains of one CU with a store between the commands
  elsif scenario = 5 then
    if c = 1 & w = 0 then
      if pc = 0 then set_instr(i, OP_STORE, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_RELEASE, 0, true, false, false, false);
      elsif pc = 2 then set_instr(i, OP_STORE, 0, false, false, false, false);
      elsif pc = 3 then set_instr(i, OP_RELEASE, 1, true, false, false, false);
      endif;
    elsif c = 0 & w = 0 then
      if pc = 0 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_ACQUIRE, 0, true, false, false, false);
      elsif pc = 2 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    elsif c = 2 & w = 0 then
      if pc = 0 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_ACQUIRE, 1, true, false, false, false);
      elsif pc = 2 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    endif;

  -- 6: wg barrier on a counter (release RMW then acquire) and a
  -- release fence followed by a relaxed flag store
  elsif scenario = 6 then
    if c = 1 & w = 0 then
      if pc = 0 then set_instr(i, OP_STORE, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_RELEASE, 0, false, true, false, false);
      elsif pc = 2 then set_instr(i, OP_ACQUIRE, 0, true, false, false, false);
      elsif pc = 3 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    elsif c = 0 & w = 0 then
      if pc = 0 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_RELEASE, 0, false, true, false, false);
      elsif pc = 2 then set_instr(i, OP_ACQUIRE, 0, true, false, false, false);
      elsif pc = 3 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    elsif c = 2 & w = 0 then
      if pc = 0 then set_instr(i, OP_STORE, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_FENCE_REL, 0, false, false, false, false);
      elsif pc = 2 then set_instr(i, OP_RELAXED, 0, false, true, true, false);
      endif;
    endif;

  -- 7: two CUs promoting against one releaser at once, one of them with a
  -- relaxed load and an acquire fence, and a second release after the command
  elsif scenario = 7 then
    if c = 1 & w = 0 then
      if pc = 0 then set_instr(i, OP_STORE, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_RELEASE, 0, true, false, false, false);
      elsif pc = 2 then set_instr(i, OP_STORE, 0, false, false, false, false);
      elsif pc = 3 then set_instr(i, OP_RELEASE, 0, false, true, false, false);
      endif;
    elsif c = 0 & w = 0 then
      if pc = 0 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_ACQUIRE, 0, true, false, false, false);
      elsif pc = 2 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    elsif c = 2 & w = 0 then
      if pc = 0 then set_instr(i, OP_RELAXED, 0, true, false, false, false);
      elsif pc = 1 then set_instr(i, OP_FENCE_ACQ, 0, false, false, false, false);
      elsif pc = 2 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    endif;

  -- 8: repeated acquires by X with the seen bit, racing releases of Y and Z
  elsif scenario = 8 then
    if c = 0 & w = 0 then
      if pc = 0 then set_instr(i, OP_ACQUIRE, 0, true, false, false, false);
      elsif pc = 1 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      elsif pc = 2 then set_instr(i, OP_ACQUIRE, 0, false, true, false, false);
      elsif pc = 3 then set_instr(i, OP_LOAD, 0, false, false, false, false);
      endif;
    elsif c = 1 & w = 0 then
      if pc = 0 then set_instr(i, OP_STORE, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_RELEASE, 0, true, true, false, false);
      endif;
    elsif c = 2 & w = 0 then
      if pc = 0 then set_instr(i, OP_STORE, 0, false, false, false, false);
      elsif pc = 1 then set_instr(i, OP_RELEASE, 0, false, true, false, false);
      endif;
    endif;
  endif;
  return i;
end;

function allowed(i : instr_t; k : kind_t) : boolean;
begin
  if k = 0 then return i.k0;
  elsif k = 1 then return i.k1;
  elsif k = 2 then return i.k2;
  else return i.k3;
  endif;
end;

function current(c : cu_t; w : wf_t) : instr_t;
begin
  return thread[c][w].instr;
end;

function op_at(c : cu_t; w : wf_t; pc : pc_t) : op_t;
var i : instr_t;
begin
  i := program(c, w, pc);
  return i.op;
end;

function cur_op(c : cu_t; w : wf_t) : op_t;
begin
  return thread[c][w].instr.op;
end;

function cur_word(c : cu_t; w : wf_t) : word_t;
begin
  return thread[c][w].instr.word;
end;

---------------------------------------------------------------------------
-- helpers

procedure join(var a : line_t; b : line_t);
begin
  for s : cu_t do
    if b[s] > a[s] then a[s] := b[s]; endif;
  endfor;
end;

function wait_max(a : wait_t; b : wait_t) : wait_t;
begin
  if a = WAIT_FRESH | b = WAIT_FRESH then return WAIT_FRESH;
  elsif a = WAIT_CURRENT | b = WAIT_CURRENT then return WAIT_CURRENT;
  else return WAIT_NONE;
  endif;
end;

function is_release(o : order_t) : boolean;
begin
  return o = ORD_RELEASE | o = ORD_ACQ_REL;
end;

function is_acquire(o : order_t) : boolean;
begin
  return o = ORD_ACQUIRE | o = ORD_ACQ_REL;
end;

-- A flit leaves its queue as soon as its sender holds a credit. A later
-- departure is covered by the flit waiting longer in the lane.
procedure send_requests(c : cu_t; b : bank_t);
begin
  for i : 1..LANE_DEPTH do
    if req_normal[c][b].sent < req_normal[c][b].count & req_credit[c][b].normal > 0 then
      req_normal[c][b].sent := req_normal[c][b].sent + 1;
      req_credit[c][b].normal := req_credit[c][b].normal - 1;
    endif;
  endfor;
end;

procedure push_req(c : cu_t; b : bank_t; r : req_t);
begin
  assert req_normal[c][b].count < REQ_QUEUE "L1 normal queue overflow";
  req_normal[c][b].q[req_normal[c][b].count] := r;
  req_normal[c][b].count := req_normal[c][b].count + 1;
  send_requests(c, b);
end;

-- the bank commits the head, and its credit starts back to the L1
procedure pop_req(c : cu_t; b : bank_t);
begin
  for i : 0..REQ_QUEUE-1 do
    if i + 1 < req_normal[c][b].count then
      req_normal[c][b].q[i] := req_normal[c][b].q[i + 1];
    endif;
  endfor;
  req_normal[c][b].count := req_normal[c][b].count - 1;
  undefine req_normal[c][b].q[req_normal[c][b].count];
  req_normal[c][b].sent := req_normal[c][b].sent - 1;
  req_credit[c][b].normal_back := req_credit[c][b].normal_back + 1;
end;

procedure send_responses(b : bank_t; c : cu_t);
begin
  for i : 1..LANE_DEPTH do
    if rsp_normal[b][c].sent < rsp_normal[b][c].count & rsp_credit[b][c].normal > 0 then
      rsp_normal[b][c].sent := rsp_normal[b][c].sent + 1;
      rsp_credit[b][c].normal := rsp_credit[b][c].normal - 1;
    endif;
  endfor;
end;

procedure push_rsp(b : bank_t; c : cu_t; r : rsp_t);
begin
  assert rsp_normal[b][c].count < RESP_QUEUE "bank response queue overflow";
  rsp_normal[b][c].q[rsp_normal[b][c].count] := r;
  rsp_normal[b][c].count := rsp_normal[b][c].count + 1;
  send_responses(b, c);
end;

-- the L1 takes the head, and its credit starts back to the bank
procedure pop_rsp(b : bank_t; c : cu_t);
begin
  for i : 0..RESP_QUEUE-1 do
    if i + 1 < rsp_normal[b][c].count then
      rsp_normal[b][c].q[i] := rsp_normal[b][c].q[i + 1];
    endif;
  endfor;
  rsp_normal[b][c].count := rsp_normal[b][c].count - 1;
  undefine rsp_normal[b][c].q[rsp_normal[b][c].count];
  rsp_normal[b][c].sent := rsp_normal[b][c].sent - 1;
  rsp_credit[b][c].normal_back := rsp_credit[b][c].normal_back + 1;
end;

procedure send_command_flit(b : bank_t; y : cu_t);
begin
  if cmd_ready[b][y] & rsp_credit[b][y].reserved then
    cmd_ready[b][y] := false;
    cmd_slot[b][y] := true;
    rsp_credit[b][y].reserved := false;
  endif;
end;

procedure reset_credits(var k : credit_t);
begin
  k.normal := LANE_DEPTH;
  k.normal_back := 0;
  k.reserved := true;
  k.reserved_back := false;
end;

procedure write_req(var r : req_t; e : epoch_t; drain : boolean; data : version_t);
begin
  undefine r;
  r.kind := RQ_WRITE; r.epoch := e; r.drain := drain; r.data := data;
end;

-- every normal-lane request to the line ahead is drain traffic
function lane_only_drain(c : cu_t; b : bank_t) : boolean;
begin
  for i : 0..REQ_QUEUE-1 do
    if i < req_normal[c][b].count then
      if req_normal[c][b].q[i].kind != RQ_WRITE then return false; endif;
      if !req_normal[c][b].q[i].drain then return false; endif;
    endif;
  endfor;
  return true;
end;

procedure advance(c : cu_t; w : wf_t);
begin
  thread[c][w].pc := thread[c][w].pc + 1;
  thread[c][w].instr := program(c, w, thread[c][w].pc);
  undefine thread[c][w].word;
  undefine thread[c][w].aop;
  undefine thread[c][w].order;
  undefine thread[c][w].scope;
  undefine thread[c][w].read_hb;
  if op_at(c, w, thread[c][w].pc) = OP_END then
    thread[c][w].state := TH_DONE;
    undefine thread[c][w].hb;
    undefine thread[c][w].fence_hb;
    undefine thread[c][w].relaxed_hb;
  else
    thread[c][w].state := TH_READY;
  endif;
end;

procedure flash_invalidate(c : cu_t);
begin
  l1[c].valid := false;
  undefine l1[c].data;
  for m : miss_t do
    if l1[c].miss[m].busy then l1[c].miss[m].no_install := true; endif;
  endfor;
end;

procedure check_load(c : cu_t; w : wf_t; line : line_t);
begin
  for s : cu_t do
    assert line[s] >= thread[c][w].hb[s] "load returned a value older than a write that happens before it";
  endfor;
end;

---------------------------------------------------------------------------
-- detector

procedure send_command(b : bank_t; y : cu_t);
begin
  assert !cmd_ready[b][y] & !cmd_slot[b][y] "drain command slot busy";
  assert !cmd_out[b][y] "second drain command outstanding";
  cmd_ready[b][y] := true;
  send_command_flit(b, y);
  cmd_out[b][y] := true;
  rel_after[b][y] := false;
end;

-- wait kind for a drain of y that covers every release processed so far
function order_drain(b : bank_t; y : cu_t) : wait_t;
begin
  if cmd_out[b][y] then
    if rel_after[b][y] then return WAIT_FRESH; else return WAIT_CURRENT; endif;
  else
    send_command(b, y);
    return WAIT_CURRENT;
  endif;
end;

procedure allocate(b : bank_t; w : word_t);
begin
  if det[b].valid then
    for p : promo_t do
      if promo[b][p].valid then undefine promo[b][p].seen_half; endif;
    endfor;
    for h : half_t do
      for y : cu_t do
        if det[b].pending[h][y] then
          evict_wait[b][y] := wait_max(evict_wait[b][y], order_drain(b, y));
        endif;
      endfor;
    endfor;
  endif;
  det[b].valid := true;
  det[b].key := word_key(w);
  for h : half_t do
    for y : cu_t do
      det[b].pending[h][y] := false;
      det[b].writer[h][y] := true;
      det[b].seen[h][y] := false;
    endfor;
  endfor;
end;

function writer_only(b : bank_t; h : half_t; x : cu_t) : boolean;
begin
  for y : cu_t do
    if det[b].writer[h][y] != (y = x) then return false; endif;
  endfor;
  return true;
end;

procedure park_or_respond(b : bank_t; x : cu_t; wf : wf_t; fence : boolean;
                          inval : boolean; wt : waits_t; seen : boolean; h : half_t);
var r : rsp_t;
    free : boolean;
begin
  if forall y : cu_t do wt[y] = WAIT_NONE endforall then
    if seen then det[b].seen[h][x] := true; endif;
    undefine r;
    if fence then r.kind := RS_FENCE; else r.kind := RS_ATOMIC; r.inval := inval; endif;
    r.wf := wf;
    push_rsp(b, x, r);
  else
    free := false;
    for p : promo_t do
      if !free & !promo[b][p].valid then
        free := true;
        promo[b][p].valid := true;
        promo[b][p].cu := x;
        promo[b][p].wf := wf;
        promo[b][p].fence := fence;
        if fence then undefine promo[b][p].inval; else promo[b][p].inval := inval; endif;
        promo[b][p].wait := wt;
        if seen then promo[b][p].seen_half := h; else undefine promo[b][p].seen_half; endif;
      endif;
    endfor;
    assert free "promotion buffer overflow";
  endif;
end;

procedure bank_atomic(b : bank_t; x : cu_t; r : req_t);
var hit : boolean;
    h : half_t;
    rel_hb : line_t;
    wt : waits_t;
    inval : boolean;
begin
  h := word_half(r.word);
  hit := det[b].valid & det[b].key = word_key(r.word);

  -- ghost value and release sequence
  if r.aop != AOP_STORE then
    thread[x][r.wf].read_hb := sync_hb[r.word];
  endif;
  if r.aop != AOP_LOAD then
    if is_release(r.order) then rel_hb := thread[x][r.wf].hb;
    else rel_hb := thread[x][r.wf].fence_hb;
    endif;
    if r.aop = AOP_STORE then
      sync_hb[r.word] := rel_hb;
    else
      join(sync_hb[r.word], rel_hb);
    endif;
  endif;

  -- release half
  if is_release(r.order) then
    if !hit then
      allocate(b, r.word);
      hit := true;
    endif;
    if r.scope = SCOPE_WG then
      det[b].pending[h][x] := true;
      if cmd_out[b][x] then rel_after[b][x] := true; endif;
    elsif !FIX_AGENT_KEEPS_PENDING then
      det[b].pending[h][x] := false;
    endif;
  endif;

  -- writer mask
  if r.aop != AOP_LOAD & hit then
    if r.aop = AOP_STORE then
      for y : cu_t do det[b].writer[h][y] := (y = x); endfor;
    else
      det[b].writer[h][x] := true;
    endif;
    -- another CU's write clears the seen bits, also of responses still parked
    for y : cu_t do
      if y != x then det[b].seen[h][y] := false; endif;
    endfor;
    for p : promo_t do
      if promo[b][p].valid then
        if promo[b][p].cu != x & !isundefined(promo[b][p].seen_half) then
          if promo[b][p].seen_half = h then undefine promo[b][p].seen_half; endif;
        endif;
      endif;
    endfor;
  endif;

  -- acquire half
  if is_acquire(r.order) then
    inval := !(hit & (writer_only(b, h, x) | (FIX_SEEN_BIT & det[b].seen[h][x])));
    for y : cu_t do
      wt[y] := WAIT_NONE;
      if y != x then
        if hit & det[b].pending[h][y] then wt[y] := order_drain(b, y); endif;
        wt[y] := wait_max(wt[y], evict_wait[b][y]);
      endif;
    endfor;
    park_or_respond(b, x, r.wf, false, inval, wt, FIX_SEEN_BIT & hit & inval, h);
  else
    for y : cu_t do wt[y] := WAIT_NONE; endfor;
    park_or_respond(b, x, r.wf, false, false, wt, false, h);
  endif;
end;

procedure bank_fence(b : bank_t; x : cu_t; r : req_t);
var wt : waits_t;
begin
  for y : cu_t do
    wt[y] := WAIT_NONE;
    if y != x then
      if det[b].valid & (det[b].pending[0][y] | det[b].pending[1][y]) then
        wt[y] := order_drain(b, y);
      endif;
      wt[y] := wait_max(wt[y], evict_wait[b][y]);
    endif;
  endfor;
  park_or_respond(b, x, r.wf, true, false, wt, false, 0);
end;

procedure bank_done(b : bank_t; y : cu_t);
var fresh : boolean;
begin
  assert cmd_out[b][y] "drain-done without a command";
  cmd_out[b][y] := false;
  fresh := false;
  for p : promo_t do
    if promo[b][p].valid then
      if promo[b][p].wait[y] = WAIT_CURRENT then promo[b][p].wait[y] := WAIT_NONE; endif;
      if promo[b][p].wait[y] = WAIT_FRESH then fresh := true; endif;
    endif;
  endfor;
  if evict_wait[b][y] = WAIT_CURRENT then evict_wait[b][y] := WAIT_NONE; endif;
  if evict_wait[b][y] = WAIT_FRESH then fresh := true; endif;
  if !rel_after[b][y] & det[b].valid then
    for h : half_t do det[b].pending[h][y] := false; endfor;
  endif;
  rel_after[b][y] := false;

  -- the fresh drain goes out as the current one completes
  if fresh then
    send_command(b, y);
    for p : promo_t do
      if promo[b][p].valid then
        if promo[b][p].wait[y] = WAIT_FRESH then promo[b][p].wait[y] := WAIT_CURRENT; endif;
      endif;
    endfor;
    if evict_wait[b][y] = WAIT_FRESH then evict_wait[b][y] := WAIT_CURRENT; endif;
  endif;
end;

procedure bank_process(b : bank_t; c : cu_t; r : req_t; reserved : boolean);
var s : rsp_t;
begin
  undefine s;
  if r.kind = RQ_WRITE then
    assert b = DATA_BANK "write to a bank without the line";
    assert l2_data[c] < r.data "writes of one CU reached the L2 out of order";
    l2_data[c] := r.data;
    s.kind := RS_ACK; s.epoch := r.epoch; s.drain := r.drain; s.reserved := reserved;
    push_rsp(b, c, s);
  elsif r.kind = RQ_READ then
    assert !reserved "read on the reserved lane";
    s.kind := RS_DATA; s.miss := r.miss; s.line := l2_data;
    push_rsp(b, c, s);
  elsif r.kind = RQ_ATOMIC then
    assert !reserved "atomic on the reserved lane";
    bank_atomic(b, c, r);
  elsif r.kind = RQ_FENCE then
    assert !reserved "fence on the reserved lane";
    bank_fence(b, c, r);
  else
    assert reserved "drain-done on the normal lane";
    bank_done(b, c);
  endif;
end;

---------------------------------------------------------------------------
-- start

ruleset sc : FIRST_SCENARIO..LAST_SCENARIO do
startstate "reset"
begin
  scenario := (SCENARIO = 0 ? sc : SCENARIO);
  for c : cu_t do
    for w : wf_t do
      undefine thread[c][w];
      thread[c][w].pc := 0;
      thread[c][w].instr := program(c, w, 0);
      if op_at(c, w, 0) = OP_END then
        thread[c][w].state := TH_DONE;
      else
        thread[c][w].state := TH_READY;
      endif;
      for b : bank_t do thread[c][w].fence_wait[b] := false; endfor;
      for s : cu_t do
        thread[c][w].hb[s] := 0;
        thread[c][w].fence_hb[s] := 0;
        thread[c][w].relaxed_hb[s] := 0;
      endfor;
    endfor;

    undefine l1[c];
    l1[c].valid := false;
    l1[c].wcb_valid := false;
    l1[c].wcb_snap := false;
    for m : miss_t do
      l1[c].miss[m].busy := false;
      l1[c].miss[m].no_install := false;
      for w : wf_t do l1[c].miss[m].waiter[w] := false; endfor;
    endfor;
    l1[c].normal_out := 0;
    l1[c].reserved_out := 0;
    l1[c].writes_out[0] := 0;
    l1[c].writes_out[1] := 0;
    l1[c].epoch := 0;
    l1[c].draining := false;
    l1[c].drain_line := DL_NONE;
    for b : bank_t do
      l1[c].cmd_pending[b] := false;
      l1[c].cmd_covered[b] := false;
      l1[c].done_owed[b] := false;
    endfor;
    for w : wf_t do l1[c].held[w] := HELD_NONE; endfor;
    l1[c].slots := 0;

    for b : bank_t do
      undefine req_normal[c][b];
      req_normal[c][b].count := 0;
      req_normal[c][b].sent := 0;
      undefine req_reserved[c][b];
      req_reserved_valid[c][b] := false;
      reset_credits(req_credit[c][b]);
      undefine rsp_normal[b][c];
      rsp_normal[b][c].count := 0;
      rsp_normal[b][c].sent := 0;
      cmd_ready[b][c] := false;
      cmd_slot[b][c] := false;
      reset_credits(rsp_credit[b][c]);
      cmd_out[b][c] := false;
      rel_after[b][c] := false;
      evict_wait[b][c] := WAIT_NONE;
    endfor;
    l2_data[c] := 0;
    next_version[c] := 0;
  endfor;

  for b : bank_t do
    undefine det[b];
    det[b].valid := false;
    for p : promo_t do
      undefine promo[b][p];
      promo[b][p].valid := false;
    endfor;
  endfor;
  for w : word_t do
    for s : cu_t do sync_hb[w][s] := 0; endfor;
  endfor;
end;
endruleset;

---------------------------------------------------------------------------
-- wavefronts

ruleset c : cu_t; w : wf_t do

  rule "store"
    thread[c][w].state = TH_READY & cur_op(c, w) = OP_STORE
  ==>
  var v : version_t;
  begin
    assert next_version[c] < MAX_VERSION "version budget";
    v := next_version[c] + 1;
    next_version[c] := v;
    thread[c][w].hb[c] := v;
    if l1[c].wcb_valid then
      l1[c].wcb_data := v;
    else
      l1[c].wcb_valid := true;
      l1[c].wcb_snap := false;
      l1[c].wcb_data := v;
    endif;
    if l1[c].valid then l1[c].data[c] := v; endif;
    for m : miss_t do
      if l1[c].miss[m].busy then l1[c].miss[m].no_install := true; endif;
    endfor;
    advance(c, w);
  endrule;

  rule "load hit"
    thread[c][w].state = TH_READY & cur_op(c, w) = OP_LOAD & l1[c].valid
  ==>
  begin
    check_load(c, w, l1[c].data);
    advance(c, w);
  endrule;

  ruleset m : miss_t do
    rule "load joins miss"
      thread[c][w].state = TH_READY & cur_op(c, w) = OP_LOAD & !l1[c].valid &
      l1[c].miss[m].busy & !l1[c].miss[m].no_install
    ==>
    begin
      l1[c].miss[m].waiter[w] := true;
      thread[c][w].state := TH_WAIT;
    endrule;

    rule "load miss"
      thread[c][w].state = TH_READY & cur_op(c, w) = OP_LOAD & !l1[c].valid &
      !(exists n : miss_t do l1[c].miss[n].busy & !l1[c].miss[n].no_install endexists) &
      !l1[c].miss[m].busy & l1[c].reserved_out = 0
    ==>
    var r : req_t;
    begin
      -- the WCB line goes ahead of the read on the same lane
      if l1[c].wcb_valid then
        write_req(r, l1[c].epoch, l1[c].wcb_snap, l1[c].wcb_data);
        push_req(c, DATA_BANK, r);
        l1[c].normal_out := l1[c].normal_out + 1;
        if l1[c].wcb_snap then
          l1[c].drain_line := DL_FLIGHT;
        else
          l1[c].writes_out[l1[c].epoch] := l1[c].writes_out[l1[c].epoch] + 1;
        endif;
        l1[c].wcb_valid := false;
        l1[c].wcb_snap := false;
        undefine l1[c].wcb_data;
      endif;
      undefine r;
      r.kind := RQ_READ;
      r.miss := m;
      push_req(c, DATA_BANK, r);
      l1[c].normal_out := l1[c].normal_out + 1;
      l1[c].miss[m].busy := true;
      l1[c].miss[m].no_install := false;
      l1[c].miss[m].waiter[w] := true;
      thread[c][w].state := TH_WAIT;
    endrule;
  endruleset;

  ruleset k : kind_t do
    rule "release atomic"
      thread[c][w].state = TH_READY & cur_op(c, w) = OP_RELEASE &
      allowed(current(c, w), k)
    ==>
    var r : req_t;
    begin
      thread[c][w].word := cur_word(c, w);
      thread[c][w].order := ORD_RELEASE;
      thread[c][w].aop := ((k = 0 | k = 2) ? AOP_STORE : AOP_RMW);
      thread[c][w].scope := (k < 2 ? SCOPE_WG : SCOPE_AGENT);
      if k < 2 then
        undefine r;
        r.kind := RQ_ATOMIC; r.wf := w; r.word := thread[c][w].word;
        r.aop := thread[c][w].aop; r.order := ORD_RELEASE; r.scope := SCOPE_WG;
        push_req(c, word_bank(r.word), r);
        thread[c][w].state := TH_WAIT;
      else
        -- agent release waits for a drain of the WCB
        l1[c].held[w] := HELD_PENDING;
        thread[c][w].state := TH_HELD;
      endif;
    endrule;

    rule "acquire atomic"
      thread[c][w].state = TH_READY & cur_op(c, w) = OP_ACQUIRE &
      allowed(current(c, w), k) & l1[c].slots < SYNC_SLOTS
    ==>
    var r : req_t;
    begin
      thread[c][w].word := cur_word(c, w);
      thread[c][w].order := (k = 1 ? ORD_ACQ_REL : ORD_ACQUIRE);
      thread[c][w].aop := (k = 1 ? AOP_RMW : AOP_LOAD);
      thread[c][w].scope := (k = 2 ? SCOPE_AGENT : SCOPE_WG);
      l1[c].slots := l1[c].slots + 1;
      undefine r;
      r.kind := RQ_ATOMIC; r.wf := w; r.word := thread[c][w].word;
      r.aop := thread[c][w].aop; r.order := thread[c][w].order; r.scope := thread[c][w].scope;
      push_req(c, word_bank(r.word), r);
      thread[c][w].state := TH_WAIT;
    endrule;

    rule "relaxed atomic"
      thread[c][w].state = TH_READY & cur_op(c, w) = OP_RELAXED &
      allowed(current(c, w), k) & k < 3
    ==>
    var r : req_t;
    begin
      thread[c][w].word := cur_word(c, w);
      thread[c][w].order := ORD_RELAXED;
      thread[c][w].aop := (k = 0 ? AOP_LOAD : (k = 1 ? AOP_STORE : AOP_RMW));
      thread[c][w].scope := SCOPE_WG;
      undefine r;
      r.kind := RQ_ATOMIC; r.wf := w; r.word := thread[c][w].word;
      r.aop := thread[c][w].aop; r.order := ORD_RELAXED; r.scope := SCOPE_WG;
      push_req(c, word_bank(r.word), r);
      thread[c][w].state := TH_WAIT;
    endrule;
  endruleset;

  rule "held release leaves"
    thread[c][w].state = TH_HELD & l1[c].held[w] = HELD_GO &
    cur_op(c, w) = OP_RELEASE
  ==>
  var r : req_t;
  begin
    l1[c].held[w] := HELD_NONE;
    undefine r;
    r.kind := RQ_ATOMIC; r.wf := w; r.word := thread[c][w].word;
    r.aop := thread[c][w].aop; r.order := ORD_RELEASE; r.scope := SCOPE_AGENT;
    push_req(c, word_bank(r.word), r);
    thread[c][w].state := TH_WAIT;
  endrule;

  rule "release fence"
    thread[c][w].state = TH_READY & cur_op(c, w) = OP_FENCE_REL
  ==>
  begin
    l1[c].held[w] := HELD_PENDING;
    thread[c][w].state := TH_HELD;
  endrule;

  rule "release fence completes"
    thread[c][w].state = TH_HELD & l1[c].held[w] = HELD_GO & cur_op(c, w) = OP_FENCE_REL
  ==>
  begin
    l1[c].held[w] := HELD_NONE;
    thread[c][w].fence_hb := thread[c][w].hb;
    advance(c, w);
  endrule;

  rule "acquire fence"
    thread[c][w].state = TH_READY & cur_op(c, w) = OP_FENCE_ACQ &
    l1[c].slots < SYNC_SLOTS
  ==>
  var r : req_t;
  begin
    l1[c].slots := l1[c].slots + 1;
    undefine r;
    r.kind := RQ_FENCE; r.wf := w;
    for b : bank_t do
      push_req(c, b, r);
      thread[c][w].fence_wait[b] := true;
    endfor;
    thread[c][w].state := TH_WAIT;
  endrule;

endruleset;

---------------------------------------------------------------------------
-- L1 write-combining buffer and drain engine

ruleset c : cu_t do

  rule "wcb age write"
    l1[c].wcb_valid & !l1[c].wcb_snap & l1[c].reserved_out = 0
  ==>
  var r : req_t;
  begin
    write_req(r, l1[c].epoch, false, l1[c].wcb_data);
    push_req(c, DATA_BANK, r);
    l1[c].normal_out := l1[c].normal_out + 1;
    l1[c].writes_out[l1[c].epoch] := l1[c].writes_out[l1[c].epoch] + 1;
    l1[c].wcb_valid := false;
    undefine l1[c].wcb_data;
  endrule;

  rule "drain snapshot"
    !l1[c].draining &
    ((exists b : bank_t do l1[c].cmd_pending[b] endexists) |
     (exists w : wf_t do l1[c].held[w] = HELD_PENDING endexists))
  ==>
  begin
    l1[c].draining := true;
    for b : bank_t do
      l1[c].cmd_covered[b] := l1[c].cmd_pending[b];
      l1[c].cmd_pending[b] := false;
    endfor;
    for w : wf_t do
      if l1[c].held[w] = HELD_PENDING then l1[c].held[w] := HELD_COVERED; endif;
    endfor;
    if l1[c].wcb_valid then
      l1[c].wcb_snap := true;
      l1[c].drain_line := DL_UNSENT;
    endif;
    -- writes already sent now belong to the snapshot
    l1[c].epoch := 1 - l1[c].epoch;
  endrule;

  rule "drain line on reserved lane"
    l1[c].draining & l1[c].drain_line = DL_UNSENT & l1[c].wcb_snap &
    l1[c].normal_out = 0 & req_credit[c][DATA_BANK].reserved
  ==>
  begin
    write_req(req_reserved[c][DATA_BANK], l1[c].epoch, true, l1[c].wcb_data);
    req_reserved_valid[c][DATA_BANK] := true;
    req_credit[c][DATA_BANK].reserved := false;
    l1[c].reserved_out := l1[c].reserved_out + 1;
    l1[c].drain_line := DL_FLIGHT;
    l1[c].wcb_valid := false;
    l1[c].wcb_snap := false;
    undefine l1[c].wcb_data;
  endrule;

  rule "drain line on normal lane"
    l1[c].draining & l1[c].drain_line = DL_UNSENT & l1[c].wcb_snap &
    l1[c].reserved_out = 0 & (l1[c].normal_out > 0 | lane_only_drain(c, DATA_BANK))
  ==>
  var r : req_t;
  begin
    write_req(r, l1[c].epoch, true, l1[c].wcb_data);
    push_req(c, DATA_BANK, r);
    l1[c].normal_out := l1[c].normal_out + 1;
    l1[c].drain_line := DL_FLIGHT;
    l1[c].wcb_valid := false;
    l1[c].wcb_snap := false;
    undefine l1[c].wcb_data;
  endrule;

  rule "drain completes"
    l1[c].draining & l1[c].drain_line = DL_NONE & l1[c].writes_out[1 - l1[c].epoch] = 0
  ==>
  begin
    for b : bank_t do
      if l1[c].cmd_covered[b] then
        l1[c].done_owed[b] := true;
        l1[c].cmd_covered[b] := false;
      endif;
    endfor;
    for w : wf_t do
      if l1[c].held[w] = HELD_COVERED then l1[c].held[w] := HELD_GO; endif;
    endfor;
    l1[c].draining := false;
  endrule;

  ruleset b : bank_t do
    rule "drain-done leaves"
      l1[c].done_owed[b] & req_credit[c][b].reserved
    ==>
    begin
      undefine req_reserved[c][b];
      req_reserved[c][b].kind := RQ_DONE;
      req_reserved_valid[c][b] := true;
      req_credit[c][b].reserved := false;
      l1[c].done_owed[b] := false;
    endrule;

    rule "drain command arrives"
      cmd_slot[b][c]
    ==>
    begin
      assert !l1[c].cmd_pending[b] & !l1[c].cmd_covered[b] & !l1[c].done_owed[b]
        "drain command while one is pending";
      cmd_slot[b][c] := false;
      rsp_credit[b][c].reserved_back := true;
      l1[c].cmd_pending[b] := true;
    endrule;

    rule "response arrives"
      rsp_normal[b][c].sent > 0
    ==>
    var s : rsp_t;
        w : wf_t;
    begin
      s := rsp_normal[b][c].q[0];
      pop_rsp(b, c);
      if s.kind = RS_ACK then
        if s.reserved then
          assert l1[c].reserved_out > 0 "unexpected reserved-lane acknowledgment";
          l1[c].reserved_out := l1[c].reserved_out - 1;
        else
          assert l1[c].normal_out > 0 "unexpected acknowledgment";
          l1[c].normal_out := l1[c].normal_out - 1;
        endif;
        if s.drain then
          assert l1[c].drain_line = DL_FLIGHT "unexpected drain-line acknowledgment";
          l1[c].drain_line := DL_NONE;
        else
          assert l1[c].writes_out[s.epoch] > 0 "unexpected write acknowledgment";
          l1[c].writes_out[s.epoch] := l1[c].writes_out[s.epoch] - 1;
        endif;

      elsif s.kind = RS_DATA then
        assert l1[c].miss[s.miss].busy "fill for an idle miss entry";
        assert l1[c].normal_out > 0 "unexpected fill";
        l1[c].normal_out := l1[c].normal_out - 1;
        if !l1[c].miss[s.miss].no_install then
          l1[c].valid := true;
          l1[c].data := s.line;
        endif;
        for v : wf_t do
          if l1[c].miss[s.miss].waiter[v] then
            assert thread[c][v].state = TH_WAIT "fill for a wavefront not waiting";
            check_load(c, v, s.line);
            l1[c].miss[s.miss].waiter[v] := false;
            advance(c, v);
          endif;
        endfor;
        l1[c].miss[s.miss].busy := false;
        l1[c].miss[s.miss].no_install := false;

      elsif s.kind = RS_ATOMIC then
        w := s.wf;
        assert thread[c][w].state = TH_WAIT & !isundefined(thread[c][w].order)
          "atomic response for a wavefront not waiting";
        -- invalidate before the response is delivered
        if is_acquire(thread[c][w].order) then
          if s.inval | thread[c][w].scope = SCOPE_AGENT then flash_invalidate(c); endif;
          join(thread[c][w].hb, thread[c][w].read_hb);
          l1[c].slots := l1[c].slots - 1;
        elsif thread[c][w].aop != AOP_STORE then
          join(thread[c][w].relaxed_hb, thread[c][w].read_hb);
        endif;
        advance(c, w);

      else
        w := s.wf;
        assert thread[c][w].state = TH_WAIT & cur_op(c, w) = OP_FENCE_ACQ &
          thread[c][w].fence_wait[b] "fence answer for a wavefront not waiting";
        thread[c][w].fence_wait[b] := false;
        if forall a : bank_t do !thread[c][w].fence_wait[a] endforall then
          flash_invalidate(c);
          join(thread[c][w].hb, thread[c][w].relaxed_hb);
          l1[c].slots := l1[c].slots - 1;
          advance(c, w);
        endif;
      endif;
    endrule;
  endruleset;

endruleset;

---------------------------------------------------------------------------
-- banks

ruleset b : bank_t; c : cu_t do

  rule "bank takes reserved"
    req_reserved_valid[c][b]
  ==>
  var r : req_t;
  begin
    r := req_reserved[c][b];
    req_reserved_valid[c][b] := false;
    undefine req_reserved[c][b];
    req_credit[c][b].reserved_back := true;
    bank_process(b, c, r, true);
  endrule;

  rule "bank takes normal"
    req_normal[c][b].sent > 0
  ==>
  var r : req_t;
  begin
    r := req_normal[c][b].q[0];
    pop_req(c, b);
    bank_process(b, c, r, false);
  endrule;

endruleset;

---------------------------------------------------------------------------
-- credit returns

-- A returning credit is counted only once a flit waits for it. Until then the
-- return touches nothing that another rule reads, so leaving it late drops
-- interleavings but no behaviour.
ruleset c : cu_t; b : bank_t do

  rule "request credit returns"
    req_credit[c][b].normal_back > 0 & req_normal[c][b].sent < req_normal[c][b].count
  ==>
  begin
    req_credit[c][b].normal_back := req_credit[c][b].normal_back - 1;
    req_credit[c][b].normal := req_credit[c][b].normal + 1;
    send_requests(c, b);
  endrule;

  rule "reserved request credit returns"
    req_credit[c][b].reserved_back &
    (l1[c].done_owed[b] | (b = DATA_BANK & l1[c].drain_line = DL_UNSENT))
  ==>
  begin
    req_credit[c][b].reserved_back := false;
    req_credit[c][b].reserved := true;
  endrule;

  rule "response credit returns"
    rsp_credit[b][c].normal_back > 0 & rsp_normal[b][c].sent < rsp_normal[b][c].count
  ==>
  begin
    rsp_credit[b][c].normal_back := rsp_credit[b][c].normal_back - 1;
    rsp_credit[b][c].normal := rsp_credit[b][c].normal + 1;
    send_responses(b, c);
  endrule;

  rule "drain command credit returns"
    rsp_credit[b][c].reserved_back & cmd_ready[b][c]
  ==>
  begin
    rsp_credit[b][c].reserved_back := false;
    rsp_credit[b][c].reserved := true;
    send_command_flit(b, c);
  endrule;

endruleset;

ruleset b : bank_t; p : promo_t do
  rule "parked response leaves"
    promo[b][p].valid & forall y : cu_t do promo[b][p].wait[y] = WAIT_NONE endforall
  ==>
  var s : rsp_t;
  begin
    undefine s;
    if promo[b][p].fence then
      s.kind := RS_FENCE;
    else
      s.kind := RS_ATOMIC;
      s.inval := promo[b][p].inval;
    endif;
    s.wf := promo[b][p].wf;
    if !isundefined(promo[b][p].seen_half) then
      det[b].seen[promo[b][p].seen_half][promo[b][p].cu] := true;
    endif;
    push_rsp(b, promo[b][p].cu, s);
    undefine promo[b][p];
    promo[b][p].valid := false;
  endrule;
endruleset;

---------------------------------------------------------------------------
-- end of run

function idle() : boolean;
begin
  return
    (forall c : cu_t do
       (forall w : wf_t do thread[c][w].state = TH_DONE endforall) &
       !l1[c].wcb_valid & !l1[c].draining &
       (forall b : bank_t do
          req_normal[c][b].count = 0 & !req_reserved_valid[c][b] &
          rsp_normal[b][c].count = 0 & !cmd_ready[b][c] & !cmd_slot[b][c] &
          !l1[c].cmd_pending[b] & !l1[c].done_owed[b] & !cmd_out[b][c]
        endforall)
     endforall) &
    (forall b : bank_t do
       forall p : promo_t do !promo[b][p].valid endforall
     endforall);
end;

rule "all done"
  idle()
==>
begin
end;

invariant "a line is in flight on one lane at a time"
  forall c : cu_t do l1[c].normal_out = 0 | l1[c].reserved_out = 0 endforall;

invariant "acquire slots match the wavefronts waiting"
  forall c : cu_t do
    l1[c].slots <= SYNC_SLOTS
  endforall;

invariant "one parked response per wavefront"
  forall b : bank_t do forall p : promo_t do forall q : promo_t do
    p = q | !promo[b][p].valid | !promo[b][q].valid |
    promo[b][p].cu != promo[b][q].cu | promo[b][p].wf != promo[b][q].wf
  endforall endforall endforall;

invariant "a drain command outstanding per bank and CU"
  forall b : bank_t do forall c : cu_t do
    (cmd_ready[b][c] -> cmd_out[b][c]) & (cmd_slot[b][c] -> cmd_out[b][c]) &
    (l1[c].cmd_pending[b] -> cmd_out[b][c]) & (l1[c].cmd_covered[b] -> cmd_out[b][c]) &
    (l1[c].done_owed[b] -> cmd_out[b][c]) & !(cmd_ready[b][c] & cmd_slot[b][c])
  endforall endforall;

function count_true(a : boolean; b : boolean; c : boolean) : 0..3;
begin
  return (a ? 1 : 0) + (b ? 1 : 0) + (c ? 1 : 0);
end;

invariant "request credits, flits and returning credits fill each lane"
  forall c : cu_t do forall b : bank_t do
    req_credit[c][b].normal + req_normal[c][b].sent + req_credit[c][b].normal_back = LANE_DEPTH &
    req_normal[c][b].sent <= req_normal[c][b].count &
    count_true(req_credit[c][b].reserved, req_reserved_valid[c][b], req_credit[c][b].reserved_back) = 1
  endforall endforall;

invariant "response credits, flits and returning credits fill each lane"
  forall b : bank_t do forall c : cu_t do
    rsp_credit[b][c].normal + rsp_normal[b][c].sent + rsp_credit[b][c].normal_back = LANE_DEPTH &
    rsp_normal[b][c].sent <= rsp_normal[b][c].count &
    count_true(rsp_credit[b][c].reserved, cmd_slot[b][c], rsp_credit[b][c].reserved_back) = 1
  endforall endforall;

invariant "a flit waits at its sender only without a credit"
  forall c : cu_t do forall b : bank_t do
    (req_normal[c][b].sent < req_normal[c][b].count -> req_credit[c][b].normal = 0) &
    (rsp_normal[b][c].sent < rsp_normal[b][c].count -> rsp_credit[b][c].normal = 0) &
    (cmd_ready[b][c] -> !rsp_credit[b][c].reserved)
  endforall endforall;
