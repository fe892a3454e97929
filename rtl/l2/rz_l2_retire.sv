// Write-retire buffer of the L2 data array. Merged lines from the W stage wait
// here, one entry per line, and leave through any sub-bank that the D stage
// leaves idle. An install into a buffered way replaces the entry with the
// fill line, and an access to a line that is buffered, or pushed in the same
// cycle, is forwarded from here. The line of a buffered entry is read out in
// the cycle after the access, from the entry picked in the access's cycle.
module rz_l2_retire
  import rz_pkg::*;
  import rz_l2_pkg::*;
#(
    parameter int unsigned RetireDepth = 8,
    localparam int unsigned CountW = $clog2(RetireDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // D stage access
    input logic              access_i,
    input logic              install_i,
    input logic [L2SetW-1:0] set_i,
    input logic [L2WayW-1:0] way_i,
    input logic [L2WayW-1:0] install_way_i,
    input logic [ LineW-1:0] install_line_i,

    // Line for the access. The held line follows one cycle later.
    output logic             forward_o,
    output logic             held_o,
    output logic [LineW-1:0] held_line_o,

    // W stage push
    input logic              push_i,
    input logic [L2SetW-1:0] push_set_i,
    input logic [L2WayW-1:0] push_way_i,
    input logic [ LineW-1:0] push_line_i,

    // Retirement into the array
    output logic              pop_o,
    output logic [L2SetW-1:0] pop_set_o,
    output logic [L2WayW-1:0] pop_way_o,
    output logic [ LineW-1:0] pop_line_o,

    output logic [CountW-1:0] count_o
);

  localparam int unsigned IndexW = (RetireDepth > 1) ? $clog2(RetireDepth) : 1;

  // Retire entries
  logic [RetireDepth-1:0] entry_valid_q;
  logic [     L2SetW-1:0] entry_set_q      [RetireDepth];
  logic [     L2WayW-1:0] entry_way_q      [RetireDepth];
  logic [      LineW-1:0] entry_line_q     [RetireDepth];

  logic [     L2SubW-1:0] access_sub;
  logic [RetireDepth-1:0] access_match;
  logic [RetireDepth-1:0] install_match;
  logic [RetireDepth-1:0] push_match;
  logic [RetireDepth-1:0] pop_candidate;
  logic                   pop;
  logic [     IndexW-1:0] pop_index;
  logic                   push_free_found;
  logic [     IndexW-1:0] push_free_index;
  logic                   push_hits_access;

  assign access_sub = set_i[L2SubW-1:0];
  assign push_hits_access = push_i && (push_set_i == set_i) && (push_way_i == way_i);

  always_comb begin
    for (int unsigned i = 0; i < RetireDepth; i++) begin
      access_match[i] = entry_valid_q[i] && (entry_set_q[i] == set_i) && (entry_way_q[i] == way_i);
      install_match[i] = entry_valid_q[i] && (entry_set_q[i] == set_i) &&
          (entry_way_q[i] == install_way_i);
      push_match[i] = entry_valid_q[i] && (entry_set_q[i] == push_set_i) &&
          (entry_way_q[i] == push_way_i);
      // An entry being coalesced into this cycle stays for a later slot.
      pop_candidate[i] = entry_valid_q[i] && !(push_i && push_match[i]) &&
          !(access_i && (entry_set_q[i][L2SubW-1:0] == access_sub));
    end
  end

  // Oldest slot is not tracked. Coalescing keeps one entry per line, so any
  // order of retirement leaves the array correct.
  always_comb begin
    pop = 1'b0;
    pop_index = '0;
    for (int i = RetireDepth - 1; i >= 0; i--) begin
      if (pop_candidate[i]) begin
        pop = 1'b1;
        pop_index = IndexW'(i);
      end
    end
  end

  // The wide line select takes a one-hot copy of the pick, so that its
  // buffer tree stays off the address, which goes on to the RAMs.
  logic [RetireDepth-1:0] pop_first;
  logic [      LineW-1:0] pop_line;

  assign pop_first = pop_candidate & ~(pop_candidate - 1'b1);

  always_comb begin
    pop_line = '0;
    for (int unsigned i = 0; i < RetireDepth; i++) begin
      if (pop_first[i]) pop_line = pop_line | entry_line_q[i];
    end
  end

  assign pop_o = pop;
  assign pop_set_o = entry_set_q[pop_index];
  assign pop_way_o = entry_way_q[pop_index];
  assign pop_line_o = pop_line;

  always_comb begin
    push_free_found = 1'b0;
    push_free_index = '0;
    for (int i = RetireDepth - 1; i >= 0; i--) begin
      if (!entry_valid_q[i]) begin
        push_free_found = 1'b1;
        push_free_index = IndexW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else begin
      if (pop) entry_valid_q[pop_index] <= 1'b0;
      if (push_i && (push_match == '0)) entry_valid_q[push_free_index] <= 1'b1;
    end
  end

  // Entry payload needs no reset, entry_valid_q guards every use. An install
  // matches on its replay way, which comes from a register, so that the late
  // way of a tag compare never reaches the line enables.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < RetireDepth; i++) begin
      if (push_i && push_match[i]) begin
        entry_line_q[i] <= push_line_i;
      end else if (install_i && install_match[i]) begin
        entry_line_q[i] <= install_line_i;
      end
    end
    if (push_i && (push_match == '0)) begin
      entry_set_q[push_free_index]  <= push_set_i;
      entry_way_q[push_free_index]  <= push_way_i;
      entry_line_q[push_free_index] <= push_line_i;
    end
  end

  always_comb begin
    count_o = '0;
    for (int unsigned i = 0; i < RetireDepth; i++) begin
      count_o = count_o + CountW'(entry_valid_q[i]);
    end
  end

  // Forward to the access. A held entry's line is read in the next cycle.
  // It cannot change at that edge, because a push to it would hit the access
  // and be forwarded instead, an install is not held, and an entry in the
  // accessed sub-bank is neither popped nor reused.
  logic                   forward;
  logic [RetireDepth-1:0] held;
  logic [RetireDepth-1:0] held_q;
  logic [      LineW-1:0] held_line;

  always_comb begin
    forward = push_hits_access;
    held = '0;
    for (int unsigned i = 0; i < RetireDepth; i++) begin
      if (access_match[i]) begin
        forward = 1'b1;
        held[i] = !push_hits_access && !install_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else if (access_i) held_q <= held;
  end

  always_comb begin
    held_line = '0;
    for (int unsigned i = 0; i < RetireDepth; i++) begin
      if (held_q[i]) held_line = held_line | entry_line_q[i];
    end
  end

  assign forward_o = forward;
  assign held_o = (held_q != '0);
  assign held_line_o = held_line;

`ifndef SYNTHESIS
  logic [IndexW-1:0] access_index;
  logic [ LineW-1:0] access_line;

  always_comb begin
    access_index = '0;
    for (int unsigned i = 0; i < RetireDepth; i++) begin
      if (access_match[i]) access_index = IndexW'(i);
    end
  end

  assign access_line = entry_line_q[access_index];

  push_has_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && (push_match == '0) |-> push_free_found);
  one_entry_per_line_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(access_match));
  install_not_pushed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(install_i && push_hits_access));
  install_on_its_way_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install_i |-> way_i == install_way_i);
  held_line_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      access_i && (held != '0) |=> held_line == $past(access_line));
  install_replaces_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_i && (access_match != '0) |=> entry_valid_q[$past(
      access_index
  )] && (entry_line_q[$past(
      access_index
  )] == $past(
      install_line_i
  )));
  pop_avoids_access_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pop && access_i |-> pop_set_o[L2SubW-1:0] != access_sub);
`endif

endmodule
