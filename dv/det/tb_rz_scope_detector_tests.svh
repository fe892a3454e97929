// Directed and random tests of the detector testbench

localparam int CuX = 0;
localparam int CuY = 1;
localparam int CuZ = 2;
localparam int CuW = 3;

int sent_count[NumCu];

always @(posedge clk) begin
  if (!rst_n) begin
    for (int y = 0; y < NumCu; y++) sent_count[y] <= 0;
  end else begin
    for (int y = 0; y < NumCu; y++)
    if (cmd_valid[y] && cmd_ready[y]) sent_count[y] <= sent_count[y] + 1;
  end
end

// Address pool for random traffic: six words in each of three sets, so
// that sets overflow and flags share 8-byte words
logic [AddrW-1:0] pool[$];

function automatic void build_pool();
  int hot[3];
  pool.delete();
  hot[0] = 0;
  hot[1] = 1;
  hot[2] = Sets - 1;
  foreach (hot[i]) begin
    for (int n = 0; n < 6; n++) pool.push_back(word_in_set(hot[i], n, (n * 3 + i) % 8));
  end
endfunction

function automatic rz_order_e random_order();
  case ($urandom_range(
      3
  ))
    0: return RZ_ORD_RELAXED;
    1: return RZ_ORD_ACQUIRE;
    2: return RZ_ORD_RELEASE;
    default: return RZ_ORD_ACQ_REL;
  endcase
endfunction

function automatic rz_scope_e random_scope();
  int pick;
  pick = $urandom_range(99);
  if (pick < 60) return RZ_SCOPE_WG;
  if (pick < 85) return RZ_SCOPE_AGENT;
  return RZ_SCOPE_SYSTEM;
endfunction

function automatic rz_amo_e random_amo();
  case ($urandom_range(
      5
  ))
    0, 1: return RZ_AMO_LOAD;
    2: return RZ_AMO_STORE;
    3: return RZ_AMO_ADD;
    4: return RZ_AMO_XCHG;
    default: return RZ_AMO_CAS;
  endcase
endfunction

// One random request, within the CU's acquire slots
function automatic void random_request();
  Req r;
  int cu;
  int kind;
  cu   = $urandom_range(NumCu - 1);
  kind = $urandom_range(99);
  if (kind < 80) begin
    logic [AddrW-1:0] addr;
    bit size64;
    rz_order_e order;
    addr   = pool[$urandom_range(pool.size()-1)];
    size64 = chance(20);
    if (!size64 && chance(50)) addr[2] = 1'b1;
    order = random_order();
    if (is_acquire(order) && (outstanding[cu] >= SyncSlots)) order = RZ_ORD_RELEASE;
    r = atomic(cu, addr, random_amo(), order, random_scope(), size64);
  end else if (kind < 88) begin
    if (outstanding[cu] >= SyncSlots) return;
    r = fence(cu, chance(50) ? RZ_ORD_ACQUIRE : RZ_ORD_ACQ_REL);
  end else if (kind < 91) begin
    r = fence(cu, RZ_ORD_RELEASE);
  end else begin
    r = new_req(chance(50) ? RZ_XREQ_READ : RZ_XREQ_WRITE, cu);
    r.addr = pool[$urandom_range(pool.size()-1)];
  end
  issue(r);
endfunction

task automatic random_traffic(int cycles, int rate_pct);
  repeat (cycles) begin
    if ((normal_q.size() < 6) && chance(rate_pct)) random_request();
    step();
  end
endtask

// Message passing: X's acquire of Y's wg flag waits for Y's drain
task automatic test_message_passing();
  logic [AddrW-1:0] flag;
  Req producer;
  Req acquire;
  Req again;
  longint done_cycle;
  quiet_knobs();
  auto_done = 0;
  flag = word_in_set(0, 0);
  producer = atomic(CuY, flag, RZ_AMO_STORE, RZ_ORD_RELEASE);
  issue(producer);
  settle();
  acquire = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(acquire);
  settle();
  run(10);
  check(acquire.parked, "acquire of a wg flag from another CU was not parked");
  check(!acquire.delivered, "promoted acquire answered before the drain");
  check(sent_count[CuY] == 1, "no drain command to the releaser");
  check(sent_count[CuX] == 0, "drain command to the acquirer");
  done_cycle = cycle;
  send_done(CuY);
  wait_delivered(acquire);
  check(acquire.deliver_cycle > done_cycle, "answered before drain-done");
  check(acquire.rsp_inval, "promoted acquire without the invalidate flag");
  again = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(again);
  wait_delivered(again);
  check(!again.parked, "acquire parked after the drain covered the release");
endtask

// The releaser's own acquire
task automatic test_own_acquire();
  logic [AddrW-1:0] flag;
  logic [AddrW-1:0] counter;
  Req r[4];
  quiet_knobs();
  flag = word_in_set(1, 0);
  counter = word_in_set(1, 1);
  r[0] = atomic(CuY, flag, RZ_AMO_STORE, RZ_ORD_RELEASE);
  r[1] = atomic(CuY, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  r[2] = atomic(CuY, counter, RZ_AMO_ADD, RZ_ORD_RELEASE);
  r[3] = atomic(CuY, counter, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  foreach (r[i]) issue(r[i]);
  wait_delivered(r[3]);
  check(r[1].delivered && !r[1].parked, "own acquire was parked");
  check(!r[1].rsp_inval, "own acquire with writer mask {Y} got the invalidate flag");
  check(!r[3].parked, "own acquire of an RMW counter was parked");
  check(r[3].rsp_inval, "acquire of a counter allocated by an RMW had no invalidate flag");
  check(sent_count[CuY] == 0, "drain command to a CU for its own acquire");
endtask

// Two CUs promote against one releaser at once
task automatic test_two_promoters();
  logic [AddrW-1:0] flag;
  Req first;
  Req second;
  quiet_knobs();
  auto_done = 0;
  flag = word_in_set(2 % Sets, 2);
  issue(atomic(CuY, flag, RZ_AMO_ADD, RZ_ORD_RELEASE));
  first  = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  second = atomic(CuZ, flag, RZ_AMO_ADD, RZ_ORD_ACQ_REL);
  issue(first);
  issue(second);
  settle();
  run(5);
  check(first.parked && second.parked, "both acquires must wait for the releaser");
  check(sent_count[CuY] == 1, "one drain command serves both acquires");
  send_done(CuY);
  wait_delivered(second);
  check(first.delivered, "older parked acquire did not leave");
  check(first.deliver_cycle < second.deliver_cycle, "parked responses left out of age order");
  check(first.rsp_inval && second.rsp_inval, "promoted acquires without the invalidate flag");
endtask

// An eviction of a pending entry racing an acquire of that entry
task automatic test_evict_race();
  logic [AddrW-1:0] flag;
  Req racing;
  Req other;
  Req own;
  quiet_knobs();
  auto_done = 0;
  flag = word_in_set(0, 0);
  issue(atomic(CuY, flag, RZ_AMO_STORE, RZ_ORD_RELEASE));
  for (int n = 1; n < 4; n++) issue(atomic(CuZ, word_in_set(0, n), RZ_AMO_STORE, RZ_ORD_RELEASE));
  settle();

  // Every way is pending, so the fifth release evicts the flag, the least
  // recently used way, while the acquire of the flag is one cycle behind
  issue(atomic(CuZ, word_in_set(0, 4), RZ_AMO_STORE, RZ_ORD_RELEASE));
  racing = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(racing);
  settle();
  check(evictions == 1, "the fifth release did not evict one entry");
  check(racing.parked, "acquire racing the eviction of a pending entry was not parked");
  check(!racing.delivered, "racing acquire answered before the drain");
  check(sent_count[CuY] == 1, "eviction did not order a drain of the pending CU");
  check(sent_count[CuZ] == 0, "drain of a CU whose entries stayed");

  // Every acquire of another CU waits for the evicted CU's drain, and the
  // evicted CU's own acquires do not
  other = atomic(CuW, word_in_set(1, 0), RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  own   = atomic(CuY, word_in_set(1, 1), RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(other);
  issue(own);
  settle();
  check(other.parked, "acquire of another word did not wait for the eviction drain");
  check(own.delivered && !own.parked, "evicted CU waited for its own drain");
  check(sent_count[CuY] == 1, "second drain command while one is outstanding");
  send_done(CuY);
  wait_delivered(racing);
  wait_delivered(other);
  check(racing.rsp_inval, "acquire that missed had no invalidate flag");
endtask

// A release after the command was sent needs a fresh drain
task automatic test_fresh_drain();
  logic [AddrW-1:0] flag;
  logic [AddrW-1:0] other_flag;
  Req first;
  Req second;
  Req third;
  quiet_knobs();
  auto_done = 0;
  flag = word_in_set(1, 2);
  issue(atomic(CuY, flag, RZ_AMO_STORE, RZ_ORD_RELEASE));
  first = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(first);
  settle();
  check(sent_count[CuY] == 1, "drain command not sent");
  issue(atomic(CuY, flag, RZ_AMO_ADD, RZ_ORD_RELEASE));
  second = atomic(CuZ, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(second);
  settle();
  check(first.parked && second.parked, "acquires not parked");
  send_done(CuY);
  wait_delivered(first);
  run(5);
  check(!second.delivered, "acquire answered by a drain sent before the release it read");
  check(sent_count[CuY] == 2, "no fresh drain command after the first drain-done");
  send_done(CuY);
  wait_delivered(second);
  third = atomic(CuW, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(third);
  wait_delivered(third);
  check(!third.parked, "pending bit left after the fresh drain");

  // A release while the command is still held in the bank is covered by it
  other_flag = word_in_set(2 % Sets, 3);
  cmd_hold[CuY] = 1;
  issue(atomic(CuY, other_flag, RZ_AMO_STORE, RZ_ORD_RELEASE));
  first = atomic(CuX, other_flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(first);
  issue(atomic(CuY, other_flag, RZ_AMO_ADD, RZ_ORD_RELEASE));
  second = atomic(CuZ, other_flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(second);
  settle();
  run(3);
  check(cmd_valid[CuY], "drain command not waiting for the reserved lane");
  cmd_hold[CuY] = 0;
  run(3);
  check(sent_count[CuY] == 3, "command not sent once the lane was free");
  send_done(CuY);
  wait_delivered(second);
  check(first.delivered, "first acquire not answered");
  check(sent_count[CuY] == 3, "fresh drain for a release processed before the command left");
endtask

// Release and acquire, two releases, and drain-done and acquire back to back
task automatic test_back_to_back();
  logic [AddrW-1:0] flag;
  logic [AddrW-1:0] pair;
  Req acquire;
  Req after_done;
  quiet_knobs();
  auto_done = 0;
  flag = word_in_set(0, 5, 3);
  issue(atomic(CuY, flag, RZ_AMO_STORE, RZ_ORD_RELEASE));
  acquire = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(acquire);
  settle();
  check(acquire.parked, "acquire right behind the allocating release missed the bypass");

  pair = word_in_set(0, 6, 4);
  issue(atomic(CuZ, pair, RZ_AMO_ADD, RZ_ORD_RELEASE));
  issue(atomic(CuW, pair, RZ_AMO_ADD, RZ_ORD_RELEASE));
  issue(atomic(CuY, pair, RZ_AMO_LOAD, RZ_ORD_ACQUIRE));
  settle();
  check(evictions == 0, "two releases of one word took two ways");
  send_done(CuZ);
  send_done(CuW);

  // Drain-done in D with an acquire of the same entry in T
  send_done(CuY);
  after_done = atomic(CuZ, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(after_done);
  wait_delivered(acquire);
  wait_delivered(after_done);
  check(!after_done.parked, "acquire right behind drain-done missed the cleared pending bit");
endtask

// Two 4-byte flags in one 8-byte word keep their own masks
task automatic test_shared_word();
  logic [AddrW-1:0] word;
  Req acquire;
  quiet_knobs();
  auto_done = 0;
  word = word_in_set(1, 3, 5);
  issue(atomic(CuY, word | 4, RZ_AMO_STORE, RZ_ORD_RELEASE));
  issue(atomic(CuX, word, RZ_AMO_STORE, RZ_ORD_RELEASE));
  acquire = atomic(CuX, word | 4, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(acquire);
  settle();
  check(acquire.parked, "acquire of Y's half did not wait for Y");
  send_done(CuY);
  wait_delivered(acquire);
  check(acquire.rsp_inval, "X's store to the other half hid Y's writer");
endtask

// An agent release leaves an earlier wg release pending
task automatic test_agent_release();
  logic [AddrW-1:0] flag;
  Req acquire;
  quiet_knobs();
  auto_done = 0;
  flag = word_in_set(0, 7, 6);
  issue(atomic(CuY, flag, RZ_AMO_ADD, RZ_ORD_RELEASE, RZ_SCOPE_WG));
  issue(atomic(CuY, flag, RZ_AMO_ADD, RZ_ORD_RELEASE, RZ_SCOPE_AGENT));
  acquire = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(acquire);
  settle();
  check(acquire.parked, "agent release cleared the pending wg release");
  send_done(CuY);
  wait_delivered(acquire);
endtask

// The seen bit, and its cancel while the response is parked
task automatic test_seen_bit();
  logic [AddrW-1:0] flag;
  Req r[6];
  quiet_knobs();
  auto_done = 1;
  flag = word_in_set(2 % Sets, 4, 2);
  issue(atomic(CuY, flag, RZ_AMO_STORE, RZ_ORD_RELEASE));
  r[0] = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(r[0]);
  wait_delivered(r[0]);
  check(r[0].parked && r[0].rsp_inval, "first acquire not promoted with the flag");
  r[1] = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(r[1]);
  wait_delivered(r[1]);
  check(!r[1].parked && !r[1].rsp_inval, "seen bit did not save the second invalidate");
  issue(atomic(CuY, flag, RZ_AMO_ADD, RZ_ORD_RELAXED));
  r[2] = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(r[2]);
  wait_delivered(r[2]);
  check(r[2].rsp_inval, "write by another CU did not clear the seen bit");
  r[3] = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(r[3]);
  wait_delivered(r[3]);
  check(!r[3].rsp_inval, "flagged response without a wait did not set the seen bit");

  // A write while the flagged response is parked cancels its seen bit
  auto_done = 0;
  issue(atomic(CuZ, flag, RZ_AMO_ADD, RZ_ORD_RELEASE));
  r[4] = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(r[4]);
  settle();
  check(r[4].parked, "acquire not parked behind Z");
  issue(atomic(CuW, flag, RZ_AMO_ADD, RZ_ORD_RELAXED));
  settle();
  send_done(CuZ);
  wait_delivered(r[4]);
  r[5] = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(r[5]);
  wait_delivered(r[5]);
  check(r[5].rsp_inval, "parked response set a seen bit that a later write had cancelled");
endtask

// Relaxed read and acquire fence, and release fence with a relaxed store
task automatic test_fence();
  logic [AddrW-1:0] flag;
  logic [AddrW-1:0] other;
  Req relaxed;
  Req acquire_fence;
  Req quiet_fence;
  Req acquire;
  quiet_knobs();
  auto_done = 0;
  flag = word_in_set(1, 4, 7);
  other = word_in_set(0, 8, 1);
  issue(atomic(CuY, flag, RZ_AMO_STORE, RZ_ORD_RELEASE));
  relaxed = atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_RELAXED);
  acquire_fence = fence(CuX);
  issue(relaxed);
  issue(acquire_fence);
  settle();
  check(!relaxed.parked, "relaxed load parked");
  check(acquire_fence.parked, "acquire fence did not wait for the pending CU");
  send_done(CuY);
  wait_delivered(acquire_fence);
  check(acquire_fence.rsp_inval, "acquire fence without the invalidate flag");
  quiet_fence = fence(CuZ, RZ_ORD_ACQ_REL);
  issue(quiet_fence);
  wait_delivered(quiet_fence);
  check(!quiet_fence.parked, "acquire fence with nothing pending was parked");

  // A release fence and a relaxed store: the flag's writer mask names Y
  issue(atomic(CuX, other, RZ_AMO_STORE, RZ_ORD_RELEASE));
  issue(fence(CuY, RZ_ORD_RELEASE));
  issue(atomic(CuY, other, RZ_AMO_STORE, RZ_ORD_RELAXED));
  acquire = atomic(CuX, other, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(acquire);
  wait_delivered(acquire);
  check(acquire.rsp_inval, "relaxed store after a release fence left the writer mask {X}");
endtask

// A wg barrier of release RMWs on one counter
task automatic test_barrier();
  logic [AddrW-1:0] counter;
  Req last;
  quiet_knobs();
  auto_done = 1;
  counter   = word_in_set(Sets - 1, 2, 0);
  issue(atomic(CuX, counter, RZ_AMO_ADD, RZ_ORD_RELEASE));
  issue(atomic(CuY, counter, RZ_AMO_ADD, RZ_ORD_RELEASE));
  issue(atomic(CuZ, counter, RZ_AMO_ADD, RZ_ORD_ACQ_REL));
  last = atomic(CuZ, counter, RZ_AMO_LOAD, RZ_ORD_ACQUIRE);
  issue(last);
  wait_delivered(last);
  check(last.rsp_inval, "barrier acquire reading its own RMW had no invalidate flag");
endtask

// Reset in mid-traffic, then an access in the first cycle after reset
task automatic test_reset();
  Req first;
  longint start;
  build_pool();
  random_traffic(1500, 60);
  apply_reset();
  hold_pct = 0;
  miss_pct = 0;
  first = atomic(CuX, pool[0], RZ_AMO_STORE, RZ_ORD_RELEASE);
  t_req = first;
  start = cycle;
  wait_delivered(first, 10);
  check(first.perform_cycle == start + 1, "access in the first cycle after reset was not taken");
  hold_pct = 20;
  miss_pct = 10;
  random_traffic(3000, 60);
  drain_all();
endtask

// X fills its whole row of the promotion buffer against Y, the last entry
// with an acquire fence. One drain command serves the row, the row leaves in
// parking order, and a second round reuses the freed entries.
task automatic test_full_row();
  Req row[$];
  quiet_knobs();
  auto_done = 0;
  for (int round = 0; round < 2; round++) begin
    row.delete();
    for (int k = 0; k < SyncSlots; k++) begin
      logic [AddrW-1:0] flag;
      flag = word_in_set(k % Sets, 4 + round, k % 8);
      issue(atomic(CuY, flag, RZ_AMO_STORE, RZ_ORD_RELEASE));
      if (k == SyncSlots - 1) row.push_back(fence(CuX));
      else row.push_back(atomic(CuX, flag, RZ_AMO_LOAD, RZ_ORD_ACQUIRE));
    end
    foreach (row[k]) issue(row[k]);
    settle();
    run(10);
    foreach (row[k]) begin
      check(row[k].parked && !row[k].delivered,
            $sformatf("round %0d: entry %0d of the row was not held for Y's drain", round, k));
    end
    check(sent_count[CuY] == round + 1,
          $sformatf("round %0d: %0d drain commands to Y for one row", round, sent_count[CuY]));
    send_done(CuY);
    foreach (row[k]) wait_delivered(row[k]);
    foreach (row[k]) begin
      check(row[k].rsp_inval, $sformatf("round %0d: entry %0d left without the invalidate flag", round, k));
      if (k > 0) begin
        check(row[k-1].deliver_cycle < row[k].deliver_cycle,
              $sformatf("round %0d: entries %0d and %0d left out of parking order", round, k - 1, k));
      end
    end
  end
endtask

task automatic test_random();
  build_pool();
  random_traffic(12000, 70);
  drain_all();
endtask

task automatic run_test(string name);
  case (name)
    "message_passing": test_message_passing();
    "own_acquire": test_own_acquire();
    "two_promoters": test_two_promoters();
    "evict_race": test_evict_race();
    "fresh_drain": test_fresh_drain();
    "back_to_back": test_back_to_back();
    "shared_word": test_shared_word();
    "agent_release": test_agent_release();
    "seen_bit": test_seen_bit();
    "fence": test_fence();
    "barrier": test_barrier();
    "reset": test_reset();
    "full_row": test_full_row();
    "random": test_random();
    default: check(0, {"unknown test ", name});
  endcase
  if (name != "random" && name != "reset") drain_all();
endtask
