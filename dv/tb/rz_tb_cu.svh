// CU port driver: one request per cycle at most, tags unique among outstanding requests
class rz_tb_wave;
  int cu;
  int wf;
  int outstanding;
  int responses;
  int max_outstanding = 8;
  bit join_wait;
  bit slot_wait;
  semaphore join_sem;
  semaphore slot_sem;

  function new(int cu, int wf);
    this.cu = cu;
    this.wf = wf;
    join_sem = new(0);
    slot_sem = new(0);
  endfunction

  function void clear();
    outstanding = 0;
    responses = 0;
    if (join_wait) join_sem.put();
    if (slot_wait) slot_sem.put();
    join_wait = 0;
    slot_wait = 0;
  endfunction

  function void retire();
    outstanding--;
    responses++;
    if (join_wait && outstanding == 0) begin
      join_wait = 0;
      join_sem.put();
    end
    if (slot_wait) begin
      slot_wait = 0;
      slot_sem.put();
    end
  endfunction
endclass

class rz_tb_cu;
  virtual rz_tb_if vif;
  rz_tb_env env;
  int index;

  rz_tb_txn pending[$];
  rz_tb_txn driving;
  rz_tb_txn inflight[int];
  bit tag_busy[256];

  int idle_pct = 15;
  int gap_max = 3;
  int gap;
  longint first_handshake = -1;

  // Tags in turn, so a stray second response finds its tag still free
  bit rotate_tags;
  int last_tag = -1;

  // Handshakes under a held valid
  longint accepts;
  longint stalls;
  longint accepts_after_stall;
  longint held_switches;
  bit stalled;
  bit valid_held;
  int last_wf = -1;

  function new(virtual rz_tb_if vif, rz_tb_env env, int index);
    this.vif = vif;
    this.env = env;
    this.index = index;
  endfunction

  function int busy();
    return pending.size() + inflight.num() + ((driving != null) ? 1 : 0);
  endfunction

  function int alloc_tag();
    int start = rotate_tags ? last_tag + 1 : int'(rng_below(256));
    for (int i = 0; i < 256; i++) begin
      int tag = (start + i) % 256;
      if (!tag_busy[tag]) begin
        last_tag = tag;
        return tag;
      end
    end
    return -1;
  endfunction

  // Phase A, after the falling edge
  function void drive(bit enable);
    if (driving == null && enable) begin
      if (gap > 0) begin
        gap--;
      end else if (pending.size() != 0) begin
        if (rng_pct(idle_pct)) begin
          gap = int'(rng_below(gap_max + 1));
        end else begin
          int tag = alloc_tag();
          if (tag >= 0) begin
            int pick = int'(rng_below(pending.size()));
            driving = pending[pick];
            pending.delete(pick);
            driving.tag = tag;
            driving.req.tag = TagW'(tag);
            driving.offer_cycle = env.cycle;
            tag_busy[tag] = 1'b1;
          end
        end
      end
    end

    if (driving != null) begin
      vif.cu_req_valid[index] = 1'b1;
      vif.cu_req[index] = driving.req;
    end else begin
      vif.cu_req_valid[index] = 1'b0;
      if (rng_pct(20)) vif.cu_req[index] = random_req();
    end
  endfunction

  // Phase B: the request handshake at the coming rising edge
  function void sample_issue(longint cycle);
    rz_tb_txn t;
    if (driving == null) begin
      valid_held = 1'b0;
      stalled = 1'b0;
      return;
    end
    if (!vif.cu_req_ready[index]) begin
      stalls++;
      stalled = 1'b1;
      return;
    end
    t = driving;
    driving = null;
    accepts++;
    if (stalled) accepts_after_stall++;
    if (valid_held && t.wf != last_wf) held_switches++;
    stalled = 1'b0;
    valid_held = 1'b1;
    last_wf = t.wf;
    t.issued = 1'b1;
    t.issue_cycle = cycle;
    inflight[t.tag] = t;
    if (first_handshake < 0) first_handshake = cycle;
    env.on_issue(t);
    t.issued_sem.put();
  endfunction

  // Phase B: the response at the coming rising edge
  function void sample_rsp(longint cycle);
    rz_cu_rsp_t rsp;
    rz_tb_txn t;
    if (!vif.cu_rsp_valid[index]) return;
    rsp = vif.cu_rsp[index];
    if (!inflight.exists(int'(rsp.tag))) begin
      tb_error($sformatf("cu %0d: response with tag %0d that has no outstanding request", index,
                         rsp.tag));
      return;
    end
    t = inflight[int'(rsp.tag)];
    inflight.delete(int'(rsp.tag));
    tag_busy[t.tag] = 1'b0;
    t.done = 1'b1;
    t.rsp_cycle = cycle;
    t.rsp_data = rsp.data;
    t.rsp_err = rsp.err;
    env.on_complete(t);
    t.done_sem.put();
  endfunction

  // Reset in mid-traffic: every request is abandoned without a response
  function void abort_all();
    rz_tb_txn all[$];
    foreach (pending[i]) all.push_back(pending[i]);
    if (driving != null) all.push_back(driving);
    foreach (inflight[tag]) all.push_back(inflight[tag]);
    foreach (all[i]) begin
      all[i].aborted = 1'b1;
      if (!all[i].issued) all[i].issued_sem.put();
      all[i].done_sem.put();
    end
    pending.delete();
    inflight.delete();
    driving = null;
    foreach (tag_busy[i]) tag_busy[i] = 1'b0;
    gap = 0;
    first_handshake = -1;
    stalled = 1'b0;
    valid_held = 1'b0;
  endfunction
endclass
