// Tree pseudo-LRU: victim from the state, and the state after touching a way
module rz_plru_tree #(
    parameter int unsigned Ways = 4,
    localparam int unsigned WayW = $clog2(Ways)
) (
    input  logic [Ways-2:0] state_i,
    input  logic [WayW-1:0] touch_way_i,
    output logic [Ways-2:0] state_o,
    output logic [WayW-1:0] victim_o
);

  // Node n has children 2n+1 and 2n+2. A node bit of 1 points the victim
  // search to the upper half.
  always_comb begin
    int unsigned node;
    node = 0;
    victim_o = '0;
    for (int unsigned level = 0; level < WayW; level++) begin
      victim_o[WayW-1-level] = state_i[node];
      node = 2 * node + 1 + 32'(state_i[node]);
    end
  end

  always_comb begin
    int unsigned node;
    state_o = state_i;
    node = 0;
    for (int unsigned level = 0; level < WayW; level++) begin
      state_o[node] = !touch_way_i[WayW-1-level];
      node = 2 * node + 1 + 32'(touch_way_i[WayW-1-level]);
    end
  end

endmodule
