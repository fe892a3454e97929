// Scope-mismatch detector encodings shared by the slice and its buffer
package rz_det_pkg;

  localparam int unsigned DetWays = 4;
  localparam int unsigned DetWayW = 2;
  localparam int unsigned DetHalves = 2;
  // One bit per pair of ways, (0,1) (0,2) (0,3) (1,2) (1,3) (2,3)
  localparam int unsigned DetLruW = 6;

  // Atomic kind as the detector sees it
  typedef enum logic [1:0] {
    DET_AOP_LOAD  = 2'd0,
    DET_AOP_STORE = 2'd1,
    DET_AOP_RMW   = 2'd2
  } det_aop_e;

  // Operation held in the D register
  typedef enum logic [1:0] {
    DET_OP_ATOMIC = 2'd0,
    DET_OP_FENCE  = 2'd1,
    DET_OP_DONE   = 2'd2
  } det_op_e;

  // Bit of the LRU vector for ways a < b, set when a was used less recently
  function automatic int unsigned det_lru_bit(int unsigned a, int unsigned b);
    int unsigned index;
    index = 0;
    for (int unsigned i = 0; i < DetWays; i++) begin
      for (int unsigned j = i + 1; j < DetWays; j++) begin
        if ((i == a) && (j == b)) return index;
        index++;
      end
    end
    return 0;
  endfunction

  // Way a was used less recently than way b
  function automatic logic det_lru_older(logic [DetLruW-1:0] lru, int unsigned a, int unsigned b);
    if (a < b) return lru[det_lru_bit(a, b)];
    return !lru[det_lru_bit(b, a)];
  endfunction

  // Make the way the most recently used
  function automatic logic [DetLruW-1:0] det_lru_touch(logic [DetLruW-1:0] lru,
                                                       logic [DetWayW-1:0] way);
    logic [DetLruW-1:0] next;
    next = lru;
    for (int unsigned i = 0; i < DetWays; i++) begin
      for (int unsigned j = i + 1; j < DetWays; j++) begin
        if (32'(way) == i) next[det_lru_bit(i, j)] = 1'b0;
        if (32'(way) == j) next[det_lru_bit(i, j)] = 1'b1;
      end
    end
    return next;
  endfunction

  // Least recently used way among the candidates, way 0 if there are none
  function automatic logic [DetWayW-1:0] det_lru_pick(logic [DetLruW-1:0] lru,
                                                      logic [DetWays-1:0] candidates);
    logic [DetWayW-1:0] way;
    way = '0;
    for (int unsigned i = 0; i < DetWays; i++) begin
      logic oldest;
      oldest = candidates[i];
      for (int unsigned j = 0; j < DetWays; j++) begin
        if ((j != i) && candidates[j] && !det_lru_older(lru, i, j)) oldest = 1'b0;
      end
      if (oldest) way = DetWayW'(i);
    end
    return way;
  endfunction

endpackage
