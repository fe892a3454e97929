-- Scope promotion, bank pipeline: tag, data, execute and write-back stages of
-- one L2 bank, cycle by cycle, with the detector set read in the tag stage and
-- written in the data stage.

const
  NUM_SCENARIOS : 5;
  -- selected by dv/murphi/model.mk; 0 checks FIRST_SCENARIO to LAST_SCENARIO
  -- in one run
  SCENARIO : 0;
  FIRST_SCENARIO : 1;
  LAST_SCENARIO : NUM_SCENARIOS;
  -- the tag-stage detector read sees the data-stage write of the same cycle
  FIX_DET_BYPASS : true;
  -- an atomic follows any older same-line atomic, and the data-stage read
  -- takes the write-back line (otherwise it follows only an atomic in the
  -- data stage, and only the execute stage takes the write-back line)
  FIX_ATOMIC_BYPASS : true;

  NUM_CU : 3;
  DET_WAYS : 2;
  TARGETS : 2;
  PROMO_ENTRIES : 3;
  RESP_DEPTH : 3;
  MAX_VERSION : 2;
  MAX_REL : 2;
  MAX_PC : 4;

type
  cu_t : 0..NUM_CU-1;
  way_t : 0..DET_WAYS-1;
  word_t : 0..1;
  val_t : 0..3;
  version_t : 0..MAX_VERSION;
  rel_t : 0..MAX_REL;
  pc_t : 0..MAX_PC;
  tgt_t : 0..TARGETS-1;
  promo_t : 0..PROMO_ENTRIES-1;

  -- LINE_S holds sync words A and B, LINE_D holds one version slot per CU
  line_id_t : enum { LINE_S, LINE_D };
  lstate_t : enum { L_INVALID, L_PARTIAL, L_FULL };
  kind_t : enum { K_ATOMIC, K_WRITE, K_READ, K_FENCE, K_DONE };
  src_t : enum { SRC_NORMAL, SRC_RESERVED, SRC_REPLAY };
  order_t : enum { ORD_RELAXED, ORD_ACQUIRE, ORD_RELEASE, ORD_ACQ_REL };
  aop_t : enum { AOP_LOAD, AOP_STORE, AOP_RMW };
  scope_t : enum { SCOPE_WG, SCOPE_AGENT };
  wait_t : enum { WAIT_NONE, WAIT_CURRENT, WAIT_FRESH };
  op_t : enum { OP_END, OP_STORE, OP_REL_ST, OP_REL_RMW, OP_AGENT_REL, OP_ACQ, OP_ACQ_RMW,
                OP_RLX_LD, OP_FENCE_ACQ, OP_WRITE, OP_READ };
  cu_state_t : enum { CU_READY, CU_WAIT, CU_DONE };
  drain_t : enum { DR_IDLE, DR_PENDING, DR_LINE, DR_DONE_SENT };

  sline_t : array [word_t] of val_t;
  dline_t : array [cu_t] of version_t;
  waits_t : array [cu_t] of wait_t;
  need_t : array [cu_t] of rel_t;

  det_entry_t : record
    valid : boolean;
    key : word_t;
    pending : array [cu_t] of boolean;
    writer : array [cu_t] of boolean;
  end;
  det_set_t : record
    way : array [way_t] of det_entry_t;
    lru : way_t;
  end;

  req_t : record
    kind : kind_t;
    cu : cu_t;
    word : word_t;
    aop : aop_t;
    order : order_t;
    scope : scope_t;
    data : version_t;
    acked : boolean;
  end;

  stage_t : record
    valid : boolean;
    src : src_t;
    req : req_t;
    tgt : tgt_t;
    tdet : det_set_t;      -- detector set as read in the tag stage
    performed : boolean;   -- hit in the data stage
    respond : boolean;     -- answers at write-back
    promo : promo_t;       -- parked response, if any
    parked : boolean;
    inval : boolean;
    sline : sline_t;       -- line read in the data stage, then the result
    exp_s : val_t;         -- ghost: sequential old value
    dline : dline_t;       -- line read in the data stage
    exp_d : dline_t;       -- ghost: sequential line for a read
    need : need_t;         -- ghost: releases the response must wait for
    inval_need : boolean;  -- ghost: the value read has another CU's write
  end;

  mshr_t : record
    active : boolean;
    line : line_id_t;
    filled : boolean;
    count : 0..TARGETS;
    issued : 0..TARGETS;
    done : 0..TARGETS;
    tgt : array [tgt_t] of req_t;
  end;

  promo_entry_t : record
    valid : boolean;
    ready : boolean;
    cu : cu_t;
    fence : boolean;
    inval : boolean;
    wait : waits_t;
    need : need_t;
    inval_need : boolean;
  end;

  rsp_lane_t : record
    count : 0..RESP_DEPTH;
    q : array [0..RESP_DEPTH-1] of kind_t;
  end;

  cu_env_t : record
    state : cu_state_t;
    pc : pc_t;
    op : op_t;
    wcb_dirty : boolean;
    drain : drain_t;
    normal_out : boolean;   -- a request on the normal lane awaits its response
    drain_out : boolean;    -- a drain line awaits its acknowledgment
  end;

var
  scenario : 1..NUM_SCENARIOS;
  tstage : stage_t;
  dstage : stage_t;
  estage : stage_t;
  wstage : stage_t;

  s_state : lstate_t;
  s_val : sline_t;
  s_dirty : array [word_t] of boolean;
  d_state : lstate_t;
  d_val : dline_t;
  d_dirty : array [cu_t] of boolean;

  mshr : mshr_t;
  owed : array [cu_t] of boolean;

  det : det_set_t;
  cmd_out : array [cu_t] of boolean;
  rel_after : array [cu_t] of boolean;
  evict_wait : waits_t;
  promo : array [promo_t] of promo_entry_t;

  lane_normal : array [cu_t] of req_t;
  lane_normal_valid : array [cu_t] of boolean;
  lane_reserved : array [cu_t] of req_t;
  lane_reserved_valid : array [cu_t] of boolean;
  rsp : array [cu_t] of rsp_lane_t;
  cmd_slot : array [cu_t] of boolean;
  env : array [cu_t] of cu_env_t;
  next_version : dline_t;

  -- ghosts: sequential values, wg releases per CU, the count each drain
  -- command covers, the count covered by a completed drain, the releases and
  -- writers in each word's release sequence, releases read by relaxed loads
  g_s : sline_t;
  g_d : dline_t;
  g_rel : need_t;
  g_mark : need_t;
  g_covered : need_t;
  g_seq_rel : array [word_t] of need_t;
  g_seq_wr : array [word_t] of array [cu_t] of boolean;
  g_rlx : array [cu_t] of need_t;

---------------------------------------------------------------------------
-- scenarios: CU 0 is X, CU 1 is Y, CU 2 is Z

function word_key(w : word_t) : word_t;
begin
  return w;
end;

function ways_used() : way_t;
begin
  -- scenario 3 has one detector way, so a second word evicts the first
  if scenario = 3 then return 0; else return DET_WAYS - 1; endif;
end;

function program(c : cu_t; pc : pc_t) : op_t;
begin
  -- 1: release, acquire and release RMW on one word, back to back after
  -- the cold miss replays them
  if scenario = 1 then
    if c = 1 then
      if pc = 0 then return OP_STORE; elsif pc = 1 then return OP_REL_ST; endif;
    elsif c = 0 then
      if pc = 0 then return OP_ACQ; elsif pc = 1 then return OP_READ; endif;
    else
      if pc = 0 then return OP_REL_RMW; elsif pc = 1 then return OP_ACQ_RMW; endif;
    endif;
  -- 2: words A and B in two ways of one set, a relaxed load and a fence
  elsif scenario = 2 then
    if c = 1 then
      if pc = 0 then return OP_STORE; elsif pc = 1 then return OP_REL_ST; endif;
    elsif c = 0 then
      if pc = 0 then return OP_RLX_LD; elsif pc = 1 then return OP_FENCE_ACQ; endif;
    else
      if pc = 0 then return OP_REL_RMW; elsif pc = 1 then return OP_ACQ; endif;
    endif;
  -- 3: one way, release on B evicts A's entry while X acquires A
  elsif scenario = 3 then
    if c = 1 then
      if pc = 0 then return OP_STORE; elsif pc = 1 then return OP_REL_ST; endif;
    elsif c = 0 then
      if pc = 0 then return OP_ACQ; endif;
    else
      if pc = 0 then return OP_REL_RMW; endif;
    endif;
  -- 4: data line writes and reads behind a miss, drain lines joining the
  -- target list, an agent release, and the single MSHR contended
  elsif scenario = 4 then
    if c = 1 then
      if pc = 0 then return OP_WRITE; elsif pc = 1 then return OP_STORE;
      elsif pc = 2 then return OP_REL_ST; endif;
    elsif c = 0 then
      if pc = 0 then return OP_READ; elsif pc = 1 then return OP_ACQ;
      elsif pc = 2 then return OP_READ; endif;
    else
      if pc = 0 then return OP_WRITE; elsif pc = 1 then return OP_AGENT_REL; endif;
    endif;
  -- 5: a second release from Y after the drain command (fresh drain), an
  -- acquire and an acquire fence waiting on Y at once
  elsif scenario = 5 then
    if c = 1 then
      if pc = 0 then return OP_STORE; elsif pc = 1 then return OP_REL_ST;
      elsif pc = 2 then return OP_STORE; elsif pc = 3 then return OP_REL_RMW; endif;
    elsif c = 0 then
      if pc = 0 then return OP_ACQ; elsif pc = 1 then return OP_ACQ; endif;
    else
      if pc = 0 then return OP_RLX_LD; elsif pc = 1 then return OP_FENCE_ACQ; endif;
    endif;
  endif;
  return OP_END;
end;

-- word used by each scenario's atomics
function op_word(c : cu_t) : word_t;
begin
  if scenario = 2 & c = 1 then return 1;
  elsif scenario = 3 & c = 2 then return 1;
  else return 0;
  endif;
end;

---------------------------------------------------------------------------
-- helpers

function line_of(r : req_t) : line_id_t;
begin
  if r.kind = K_ATOMIC then return LINE_S; else return LINE_D; endif;
end;

function has_line(r : req_t) : boolean;
begin
  return r.kind = K_ATOMIC | r.kind = K_WRITE | r.kind = K_READ;
end;

function is_release(o : order_t) : boolean;
begin
  return o = ORD_RELEASE | o = ORD_ACQ_REL;
end;

function is_acquire(o : order_t) : boolean;
begin
  return o = ORD_ACQUIRE | o = ORD_ACQ_REL;
end;

function wait_max(a : wait_t; b : wait_t) : wait_t;
begin
  if a = WAIT_FRESH | b = WAIT_FRESH then return WAIT_FRESH;
  elsif a = WAIT_CURRENT | b = WAIT_CURRENT then return WAIT_CURRENT;
  else return WAIT_NONE;
  endif;
end;

function line_state(l : line_id_t) : lstate_t;
begin
  if l = LINE_S then return s_state; else return d_state; endif;
end;

procedure clear_stage(var s : stage_t);
begin
  undefine s;
  s.valid := false;
end;

procedure push_rsp(c : cu_t; k : kind_t);
begin
  assert rsp[c].count < RESP_DEPTH "response lane overflow";
  rsp[c].q[rsp[c].count] := k;
  rsp[c].count := rsp[c].count + 1;
end;

-- response leaves the bank: promotion and invalidate checks
procedure check_acquire(x : cu_t; need : need_t; inval_need : boolean; inval : boolean);
begin
  for y : cu_t do
    if y != x then
      assert need[y] <= g_covered[y]
        "acquire answered before the drain of a wg release it reads";
    endif;
  endfor;
  assert !inval_need | inval "acquire of another CU's value without the invalidate flag";
end;

---------------------------------------------------------------------------
-- detector, data stage

procedure send_command(y : cu_t);
begin
  assert !cmd_slot[y] & !cmd_out[y] "second drain command outstanding";
  cmd_slot[y] := true;
  cmd_out[y] := true;
  rel_after[y] := false;
  g_mark[y] := g_rel[y];
end;

function order_drain(y : cu_t) : wait_t;
begin
  if cmd_out[y] then
    if rel_after[y] then return WAIT_FRESH; else return WAIT_CURRENT; endif;
  else
    send_command(y);
    return WAIT_CURRENT;
  endif;
end;

function find_way(var set : det_set_t; key : word_t; var hit : boolean) : way_t;
var found : way_t;
begin
  hit := false;
  found := 0;
  for i : way_t do
    if i <= ways_used() & set.way[i].valid & set.way[i].key = key & !hit then
      hit := true;
      found := i;
    endif;
  endfor;
  return found;
end;

function victim(var set : det_set_t) : way_t;
var v : way_t;
    chosen : boolean;
begin
  chosen := false;
  v := set.lru;
  for i : way_t do
    if i <= ways_used() & !set.way[i].valid & !chosen then chosen := true; v := i; endif;
  endfor;
  if !chosen then
    if ways_used() = 0 then
      v := 0;
    elsif forall y : cu_t do !set.way[set.lru].pending[y] endforall then
      v := set.lru;
    elsif forall y : cu_t do !set.way[1 - set.lru].pending[y] endforall then
      v := 1 - set.lru;
    else
      v := set.lru;
    endif;
  endif;
  return v;
end;

procedure touch(var set : det_set_t; i : way_t);
begin
  if ways_used() > 0 then set.lru := 1 - i; endif;
end;

procedure promo_alloc(var s : stage_t; x : cu_t; fence : boolean; wt : waits_t);
var free : boolean;
begin
  free := false;
  for p : promo_t do
    if !free & !promo[p].valid then
      free := true;
      promo[p].valid := true;
      promo[p].ready := false;
      promo[p].cu := x;
      promo[p].fence := fence;
      promo[p].inval := s.inval;
      promo[p].wait := wt;
      promo[p].need := s.need;
      promo[p].inval_need := s.inval_need;
      s.promo := p;
    endif;
  endfor;
  assert free "promotion buffer overflow";
  s.parked := true;
end;

-- atomic that hits: detector update from the tag-stage copy, ghosts
procedure data_atomic(var s : stage_t);
var set : det_set_t;
    i : way_t;
    hit : boolean;
    x : cu_t;
    w : word_t;
    wt : waits_t;
begin
  set := s.tdet;
  x := s.req.cu;
  w := s.req.word;
  i := find_way(set, word_key(w), hit);

  -- ghosts in arrival order
  s.exp_s := g_s[w];
  if is_acquire(s.req.order) then
    s.need := g_seq_rel[w];
    s.inval_need := exists y : cu_t do y != x & g_seq_wr[w][y] endexists;
  elsif s.req.aop != AOP_STORE then
    for y : cu_t do
      if g_seq_rel[w][y] > g_rlx[x][y] then g_rlx[x][y] := g_seq_rel[w][y]; endif;
    endfor;
  endif;
  if s.req.aop = AOP_STORE then
    g_s[w] := x + 1;
    for y : cu_t do g_seq_rel[w][y] := 0; g_seq_wr[w][y] := (y = x); endfor;
  elsif s.req.aop = AOP_RMW then
    g_s[w] := (g_s[w] + 1) % 4;
    g_seq_wr[w][x] := true;
  endif;
  if is_release(s.req.order) & s.req.scope = SCOPE_WG then
    assert g_rel[x] < MAX_REL "release budget";
    g_rel[x] := g_rel[x] + 1;
    if s.req.aop != AOP_LOAD then g_seq_rel[w][x] := g_rel[x]; endif;
  endif;

  -- release half
  if is_release(s.req.order) then
    if !hit then
      i := victim(set);
      if set.way[i].valid then
        for y : cu_t do
          if set.way[i].pending[y] then
            evict_wait[y] := wait_max(evict_wait[y], order_drain(y));
          endif;
        endfor;
      endif;
      set.way[i].valid := true;
      set.way[i].key := word_key(w);
      for y : cu_t do
        set.way[i].pending[y] := false;
        set.way[i].writer[y] := true;
      endfor;
      hit := true;
    endif;
    if s.req.scope = SCOPE_WG then
      set.way[i].pending[x] := true;
      if cmd_out[x] then rel_after[x] := true; endif;
    endif;
  endif;

  -- writer mask
  if hit & s.req.aop = AOP_STORE then
    for y : cu_t do set.way[i].writer[y] := (y = x); endfor;
  elsif hit & s.req.aop = AOP_RMW then
    set.way[i].writer[x] := true;
  endif;
  if hit then touch(set, i); endif;

  -- acquire half
  for y : cu_t do wt[y] := WAIT_NONE; endfor;
  if is_acquire(s.req.order) then
    s.inval := !(hit & forall y : cu_t do set.way[i].writer[y] = (y = x) endforall);
    for y : cu_t do
      if y != x then
        if hit & set.way[i].pending[y] then wt[y] := order_drain(y); endif;
        wt[y] := wait_max(wt[y], evict_wait[y]);
      endif;
    endfor;
  else
    s.inval := false;
  endif;
  if exists y : cu_t do wt[y] != WAIT_NONE endexists then
    promo_alloc(s, x, false, wt);
  endif;

  -- the whole set is written back from the tag-stage copy
  det := set;
end;

procedure data_fence(var s : stage_t);
var wt : waits_t;
    x : cu_t;
begin
  x := s.req.cu;
  s.need := g_rlx[x];
  s.inval_need := false;
  s.inval := true;
  for y : cu_t do
    wt[y] := WAIT_NONE;
    if y != x then
      if exists i : way_t do i <= ways_used() & s.tdet.way[i].valid & s.tdet.way[i].pending[y] endexists then
        wt[y] := order_drain(y);
      endif;
      wt[y] := wait_max(wt[y], evict_wait[y]);
    endif;
  endfor;
  if exists y : cu_t do wt[y] != WAIT_NONE endexists then
    promo_alloc(s, x, true, wt);
  endif;
end;

procedure data_done(var s : stage_t);
var set : det_set_t;
    y : cu_t;
    fresh : boolean;
begin
  set := s.tdet;
  y := s.req.cu;
  assert cmd_out[y] "drain-done without a command";
  cmd_out[y] := false;
  g_covered[y] := g_mark[y];
  fresh := false;
  for p : promo_t do
    if promo[p].valid then
      if promo[p].wait[y] = WAIT_CURRENT then promo[p].wait[y] := WAIT_NONE; endif;
      if promo[p].wait[y] = WAIT_FRESH then fresh := true; endif;
    endif;
  endfor;
  if evict_wait[y] = WAIT_CURRENT then evict_wait[y] := WAIT_NONE; endif;
  if evict_wait[y] = WAIT_FRESH then fresh := true; endif;
  if !rel_after[y] then
    for i : way_t do
      if set.way[i].valid then set.way[i].pending[y] := false; endif;
    endfor;
  endif;
  rel_after[y] := false;
  if fresh then
    send_command(y);
    for p : promo_t do
      if promo[p].valid then
        if promo[p].wait[y] = WAIT_FRESH then promo[p].wait[y] := WAIT_CURRENT; endif;
      endif;
    endfor;
    if evict_wait[y] = WAIT_FRESH then evict_wait[y] := WAIT_CURRENT; endif;
  endif;
  det := set;
end;

-- may an MSHR be given to CU c (owed CUs first)
function mshr_for(c : cu_t) : boolean;
begin
  return !mshr.active & (owed[c] | forall y : cu_t do !owed[y] endforall);
end;

-- fill of the MSHR's line: memory data never overwrites dirty bytes, and
-- memory holds zeros
procedure install_line(l : line_id_t);
begin
  if l = LINE_S then
    for v : word_t do if !s_dirty[v] then s_val[v] := 0; endif; endfor;
    s_state := L_FULL;
  else
    for y : cu_t do if !d_dirty[y] then d_val[y] := 0; endif; endfor;
    d_state := L_FULL;
  endif;
end;

-- data stage: hit, join a target list, or refuse (retry from the lane)
procedure data_stage(var s : stage_t; var committed : boolean; w0 : stage_t);
var l : line_id_t;
    hit : boolean;
    c : cu_t;
begin
  s.performed := false;
  s.respond := false;
  s.parked := false;
  committed := true;
  c := s.req.cu;
  if s.req.kind = K_DONE then
    data_done(s);
  elsif s.req.kind = K_FENCE then
    s.respond := true;
    data_fence(s);
  else
    l := line_of(s.req);
    -- the first target's replay installs the line, with memory data under
    -- the dirty bytes, before its own access
    if s.src = SRC_REPLAY & s.tgt = 0 then
      install_line(l);
    endif;
    if l = LINE_S then
      hit := s_state = L_FULL | (s_state = L_PARTIAL & s_dirty[s.req.word]);
    elsif s.req.kind = K_READ then
      hit := d_state = L_FULL;
    else
      hit := true;
    endif;
    -- a line with an active MSHR takes new requests on its target list
    if s.src != SRC_REPLAY & mshr.active & mshr.line = l then
      hit := false;
    endif;

    if hit then
      s.performed := true;
      s.respond := !(s.req.kind = K_WRITE & s.req.acked);
      if s.req.kind = K_ATOMIC then
        s.sline := s_val;
        if FIX_ATOMIC_BYPASS & w0.valid & w0.performed & w0.req.kind = K_ATOMIC then
          s.sline := w0.sline;
        endif;
        data_atomic(s);
      elsif s.req.kind = K_READ then
        s.dline := d_val;
        s.exp_d := g_d;
      else
        assert g_d[c] < s.req.data "writes of one CU out of order";
        g_d[c] := s.req.data;
        if d_state = L_INVALID then d_state := L_PARTIAL; endif;
      endif;
      if s.src = SRC_REPLAY then
        mshr.done := mshr.done + 1;
        if mshr.done = mshr.count then
          undefine mshr;
          mshr.active := false;
        endif;
      endif;
    elsif mshr.active & mshr.line = l & mshr.count < TARGETS then
      -- a write is acknowledged when it joins the list
      mshr.tgt[mshr.count] := s.req;
      if s.req.kind = K_WRITE then
        mshr.tgt[mshr.count].acked := true;
        s.respond := true;
      endif;
      mshr.count := mshr.count + 1;
    elsif mshr_for(c) then
      owed[c] := false;
      mshr.active := true;
      mshr.line := l;
      mshr.filled := false;
      mshr.count := 1;
      mshr.issued := 0;
      mshr.done := 0;
      mshr.tgt[0] := s.req;
      if s.req.kind = K_WRITE then
        mshr.tgt[0].acked := true;
        s.respond := true;
      endif;
    else
      if !mshr.active | mshr.line != l then owed[c] := true; endif;
      committed := false;
    endif;
  endif;
end;

-- same-line hazard with an older request in data, execute or write-back
function writes_line(s : stage_t; l : line_id_t) : boolean;
begin
  if !s.valid then return false; endif;
  if !has_line(s.req) then return false; endif;
  if line_of(s.req) != l then return false; endif;
  -- a plain read hit neither writes nor allocates
  return !(s.req.kind = K_READ & line_state(l) = L_FULL);
end;

function tag_stall(s : stage_t; d : stage_t; e : stage_t; w : stage_t) : boolean;
var l : line_id_t;
begin
  if !has_line(s.req) then return false; endif;
  l := line_of(s.req);
  -- back-to-back atomics to one line go on and take the forwarded line
  if s.req.kind = K_ATOMIC & FIX_ATOMIC_BYPASS then
    return (writes_line(d, l) & d.req.kind != K_ATOMIC) |
           (writes_line(e, l) & e.req.kind != K_ATOMIC) |
           (writes_line(w, l) & w.req.kind != K_ATOMIC);
  endif;
  if s.req.kind = K_ATOMIC & d.valid & d.req.kind = K_ATOMIC then
    return (writes_line(e, l) & e.req.kind != K_ATOMIC) |
           (writes_line(w, l) & w.req.kind != K_ATOMIC);
  endif;
  return writes_line(d, l) | writes_line(e, l) | writes_line(w, l);
end;

-- head of a lane already in the tag or data stage
function in_pipe(c : cu_t; src : src_t) : boolean;
begin
  return (tstage.valid & tstage.src = src & tstage.req.cu = c) |
         (dstage.valid & dstage.src = src & dstage.req.cu = c);
end;

function replay_ready() : boolean;
begin
  return mshr.active & mshr.filled & mshr.issued < mshr.count;
end;

function reserved_ready(c : cu_t) : boolean;
begin
  return lane_reserved_valid[c] & !in_pipe(c, SRC_RESERVED);
end;

function normal_ready(c : cu_t) : boolean;
begin
  return lane_normal_valid[c] & !in_pipe(c, SRC_NORMAL);
end;

---------------------------------------------------------------------------
-- start

ruleset sc : FIRST_SCENARIO..LAST_SCENARIO do
startstate "reset"
begin
  scenario := (SCENARIO = 0 ? sc : SCENARIO);
  clear_stage(tstage);
  clear_stage(dstage);
  clear_stage(estage);
  clear_stage(wstage);
  s_state := L_INVALID;
  d_state := L_INVALID;
  for w : word_t do
    s_val[w] := 0; s_dirty[w] := false; g_s[w] := 0;
    for y : cu_t do g_seq_rel[w][y] := 0; g_seq_wr[w][y] := false; endfor;
  endfor;
  undefine mshr;
  mshr.active := false;
  undefine det;
  det.lru := 0;
  for i : way_t do det.way[i].valid := false; endfor;
  for p : promo_t do undefine promo[p]; promo[p].valid := false; endfor;
  for c : cu_t do
    d_val[c] := 0; d_dirty[c] := false; g_d[c] := 0;
    owed[c] := false;
    cmd_out[c] := false; rel_after[c] := false; evict_wait[c] := WAIT_NONE;
    undefine lane_normal[c]; lane_normal_valid[c] := false;
    undefine lane_reserved[c]; lane_reserved_valid[c] := false;
    undefine rsp[c]; rsp[c].count := 0;
    cmd_slot[c] := false;
    env[c].pc := 0;
    env[c].op := program(c, 0);
    env[c].state := (env[c].op = OP_END ? CU_DONE : CU_READY);
    env[c].wcb_dirty := false;
    env[c].drain := DR_IDLE;
    env[c].normal_out := false;
    env[c].drain_out := false;
    next_version[c] := 0;
    g_rel[c] := 0; g_mark[c] := 0; g_covered[c] := 0;
    for y : cu_t do g_rlx[c][y] := 0; endfor;
  endfor;
end;
endruleset;

---------------------------------------------------------------------------
-- bank clock: every stage moves at once; src picks the arbitration winner
-- among requesters of the highest ready class (0 none, 1 replay,
-- 2..4 reserved lane of CU 0..2, 5..7 normal lane of CU 0..2)

ruleset pick : 0..7 do
rule "clock"
  (pick = 0) |
  (pick = 1 & replay_ready()) |
  (pick >= 2 & pick <= 4 & !replay_ready() & reserved_ready(pick - 2)) |
  (pick >= 5 & !replay_ready() &
   (forall c : cu_t do !reserved_ready(c) endforall) & normal_ready(pick - 5))
==>
var w0 : stage_t;
    e0 : stage_t;
    d0 : stage_t;
    t0 : stage_t;
    det0 : det_set_t;
    committed : boolean;
    moved : boolean;
    left : boolean;
    c : cu_t;
    w : word_t;
begin
  w0 := wstage;
  e0 := estage;
  d0 := dstage;
  t0 := tstage;
  det0 := det;

  -- write-back: the response or the parked entry; the array write lands
  -- at the end of the cycle, after the data-stage read
  if w0.valid & w0.respond then
    if w0.parked then
      promo[w0.promo].ready := true;
    else
      if w0.req.kind = K_ATOMIC & is_acquire(w0.req.order) then
        check_acquire(w0.req.cu, w0.need, w0.inval_need, w0.inval);
      elsif w0.req.kind = K_FENCE then
        check_acquire(w0.req.cu, w0.need, false, true);
      elsif w0.req.kind = K_READ then
        for y : cu_t do
          assert w0.dline[y] = w0.exp_d[y] "read returned a line other than the last write";
        endfor;
      endif;
      if w0.req.kind = K_WRITE & w0.src = SRC_RESERVED then
        push_rsp(w0.req.cu, K_DONE);
      else
        push_rsp(w0.req.cu, w0.req.kind);
      endif;
    endif;
  endif;

  -- one parked response leaves per cycle, oldest index first
  left := false;
  for p : promo_t do
    if !left & promo[p].valid & promo[p].ready &
       forall y : cu_t do promo[p].wait[y] = WAIT_NONE endforall then
      left := true;
      check_acquire(promo[p].cu, promo[p].need, promo[p].inval_need, promo[p].inval);
      if promo[p].fence then push_rsp(promo[p].cu, K_FENCE);
      else push_rsp(promo[p].cu, K_ATOMIC); endif;
      undefine promo[p];
      promo[p].valid := false;
    endif;
  endfor;

  -- execute: atomic unit, with the line forwarded from write-back
  wstage := e0;
  if e0.valid & e0.performed & e0.req.kind = K_ATOMIC then
    if w0.valid & w0.performed & w0.req.kind = K_ATOMIC then
      wstage.sline := w0.sline;
    endif;
    w := e0.req.word;
    assert wstage.sline[w] = e0.exp_s "atomic read a value other than the last in order";
    if e0.req.aop = AOP_STORE then
      wstage.sline[w] := e0.req.cu + 1;
    elsif e0.req.aop = AOP_RMW then
      wstage.sline[w] := (wstage.sline[w] + 1) % 4;
    endif;
  endif;

  -- data stage
  clear_stage(estage);
  if d0.valid then
    data_stage(d0, committed, w0);
    c := d0.req.cu;
    if committed then
      if d0.src = SRC_NORMAL then
        undefine lane_normal[c];
        lane_normal_valid[c] := false;
      elsif d0.src = SRC_RESERVED then
        undefine lane_reserved[c];
        lane_reserved_valid[c] := false;
      endif;
      if d0.performed | d0.respond then
        estage := d0;
        if !d0.performed then undefine estage.sline; endif;
      endif;
    endif;
  endif;

  -- tag stage: detector lookup, same-line interlock
  clear_stage(dstage);
  moved := false;
  if t0.valid then
    if !tag_stall(t0, d0, e0, w0) then
      dstage := t0;
      if FIX_DET_BYPASS then dstage.tdet := det; else dstage.tdet := det0; endif;
      moved := true;
    endif;
  endif;

  -- write-back array write
  if w0.valid & w0.performed then
    if w0.req.kind = K_ATOMIC then
      s_val := w0.sline;
      if w0.req.aop != AOP_LOAD then s_dirty[w0.req.word] := true; endif;
      if s_state = L_INVALID then s_state := L_PARTIAL; endif;
    elsif w0.req.kind = K_WRITE then
      d_val[w0.req.cu] := w0.req.data;
      d_dirty[w0.req.cu] := true;
    endif;
  endif;

  -- arbitration into the tag stage
  if t0.valid & !moved then
    tstage := t0;
  else
    clear_stage(tstage);
    if pick != 0 then
      tstage.valid := true;
      if pick = 1 then
        tstage.src := SRC_REPLAY;
        tstage.req := mshr.tgt[mshr.issued];
        tstage.tgt := mshr.issued;
        mshr.issued := mshr.issued + 1;
      elsif pick <= 4 then
        tstage.src := SRC_RESERVED;
        tstage.req := lane_reserved[pick - 2];
      else
        tstage.src := SRC_NORMAL;
        tstage.req := lane_normal[pick - 5];
      endif;
    endif;
  endif;
endrule;
endruleset;

---------------------------------------------------------------------------
-- memory and CUs

rule "memory returns fill"
  mshr.active & !mshr.filled
==>
begin
  mshr.filled := true;
end;

ruleset c : cu_t do

  rule "cu issues"
    env[c].state = CU_READY & !lane_normal_valid[c]
  ==>
  var r : req_t;
      op : op_t;
  begin
    op := env[c].op;
    if op = OP_STORE then
      -- the store waits in the write-combining buffer
      assert next_version[c] < MAX_VERSION "version budget";
      next_version[c] := next_version[c] + 1;
      env[c].wcb_dirty := true;
      env[c].pc := env[c].pc + 1;
      env[c].op := program(c, env[c].pc);
      env[c].state := (env[c].op = OP_END ? CU_DONE : CU_READY);
    else
      undefine r;
      r.cu := c;
      if op = OP_WRITE then
        assert next_version[c] < MAX_VERSION "version budget";
        next_version[c] := next_version[c] + 1;
        r.kind := K_WRITE; r.data := next_version[c]; r.acked := false;
      elsif op = OP_READ then
        r.kind := K_READ;
      elsif op = OP_FENCE_ACQ then
        r.kind := K_FENCE;
      else
        r.kind := K_ATOMIC;
        r.word := op_word(c);
        r.scope := SCOPE_WG;
        if op = OP_REL_ST then r.aop := AOP_STORE; r.order := ORD_RELEASE;
        elsif op = OP_REL_RMW then r.aop := AOP_RMW; r.order := ORD_RELEASE;
        elsif op = OP_AGENT_REL then r.aop := AOP_RMW; r.order := ORD_RELEASE; r.scope := SCOPE_AGENT;
        elsif op = OP_ACQ then r.aop := AOP_LOAD; r.order := ORD_ACQUIRE;
        elsif op = OP_ACQ_RMW then r.aop := AOP_RMW; r.order := ORD_ACQ_REL;
        else r.aop := AOP_LOAD; r.order := ORD_RELAXED;
        endif;
      endif;
      lane_normal[c] := r;
      lane_normal_valid[c] := true;
      env[c].normal_out := true;
      env[c].state := CU_WAIT;
    endif;
  endrule;

  rule "cu takes response"
    rsp[c].count > 0
  ==>
  var k : kind_t;
  begin
    k := rsp[c].q[0];
    for i := 0 to RESP_DEPTH - 2 do
      if i + 1 < rsp[c].count then rsp[c].q[i] := rsp[c].q[i + 1]; endif;
    endfor;
    rsp[c].count := rsp[c].count - 1;
    undefine rsp[c].q[rsp[c].count];
    if k = K_DONE then
      assert env[c].drain_out "drain-line acknowledgment nobody waits for";
      env[c].drain_out := false;
    else
      assert env[c].state = CU_WAIT & env[c].normal_out "response nobody waits for";
      env[c].normal_out := false;
      env[c].pc := env[c].pc + 1;
      env[c].op := program(c, env[c].pc);
      env[c].state := (env[c].op = OP_END ? CU_DONE : CU_READY);
    endif;
  endrule;

  rule "cu takes drain command"
    cmd_slot[c]
  ==>
  begin
    assert env[c].drain != DR_PENDING & env[c].drain != DR_LINE "drain command while one is pending";
    cmd_slot[c] := false;
    -- snapshot: a line stored later waits for the next drain
    env[c].drain := (env[c].wcb_dirty ? DR_LINE : DR_PENDING);
  endrule;

  -- the WCB line goes on the reserved lane, or behind a normal-lane request
  -- of this CU to the same line
  rule "cu sends drain line"
    env[c].drain = DR_LINE & !lane_reserved_valid[c] &
    !(lane_normal_valid[c] & (lane_normal[c].kind = K_WRITE | lane_normal[c].kind = K_READ))
  ==>
  begin
    undefine lane_reserved[c];
    lane_reserved[c].kind := K_WRITE;
    lane_reserved[c].cu := c;
    lane_reserved[c].data := next_version[c];
    lane_reserved[c].acked := false;
    lane_reserved_valid[c] := true;
    env[c].wcb_dirty := false;
    env[c].drain_out := true;
    env[c].drain := DR_PENDING;
  endrule;

  rule "cu sends drain-done"
    env[c].drain = DR_PENDING & !env[c].drain_out &
    !lane_reserved_valid[c] & !(env[c].normal_out & env[c].op = OP_WRITE)
  ==>
  begin
    undefine lane_reserved[c];
    lane_reserved[c].kind := K_DONE;
    lane_reserved[c].cu := c;
    lane_reserved_valid[c] := true;
    env[c].drain := DR_DONE_SENT;
  endrule;

endruleset;

---------------------------------------------------------------------------
-- end of run

function idle() : boolean;
begin
  return !tstage.valid & !dstage.valid & !estage.valid & !wstage.valid & !mshr.active &
    (forall p : promo_t do !promo[p].valid endforall) &
    (forall c : cu_t do
       env[c].state = CU_DONE & !lane_normal_valid[c] & !lane_reserved_valid[c] &
       rsp[c].count = 0 & !cmd_slot[c] & !cmd_out[c] &
       env[c].drain != DR_PENDING & env[c].drain != DR_LINE
     endforall);
end;

invariant "final values match the arrival order"
  !idle() | ((forall w : word_t do s_val[w] = g_s[w] endforall) &
             (forall y : cu_t do d_val[y] = g_d[y] endforall));

invariant "one detector way per key"
  forall i : way_t do forall j : way_t do
    i = j | !det.way[i].valid | !det.way[j].valid | det.way[i].key != det.way[j].key
  endforall endforall;

invariant "one parked response per CU"
  forall p : promo_t do forall q : promo_t do
    p = q | !promo[p].valid | !promo[q].valid | promo[p].cu != promo[q].cu
  endforall endforall;

liveness "every run can finish"
  idle();
