// Atomic ALU for one naturally aligned 4- or 8-byte word of a line.
// It picks the word at offset_i out of line_i, applies the operation and puts
// the result back, so line_o is the line to retire and old_o the value to
// return. The bank checks alignment and opcode before the unit is used, and
// decides whether line_o is written at all (an atomic load never is).
module rz_l2_atomic
  import rz_pkg::*;
(
    input  rz_amo_e               amo_i,
    input  logic                  size64_i,
    input  logic    [OffsetW-1:0] offset_i,
    input  logic    [  WordW-1:0] operand_i,
    input  logic    [  WordW-1:0] compare_i,
    input  logic    [  LineW-1:0] line_i,
    output logic    [  LineW-1:0] line_o,
    output logic    [  WordW-1:0] old_o
);

  localparam int unsigned HalfW = WordW / 2;
  localparam int unsigned Dwords = LineW / WordW;

  logic [WordW-1:0] dword;
  logic [HalfW-1:0] old_half;
  logic [WordW-1:0] old_value;
  logic [WordW-1:0] operand;
  logic [WordW-1:0] compare;
  logic [WordW-1:0] sum;
  logic             signed_less;
  logic             unsigned_less;
  logic [WordW-1:0] result;
  logic [WordW-1:0] new_dword;

  // The bank rejects misaligned words, so addr[1:0] is never looked at.
  logic             unused_offset;
  assign unused_offset = ^offset_i[1:0];

  // Word select
  assign dword = line_i[offset_i[5:3]*WordW+:WordW];
  assign old_half = offset_i[2] ? dword[WordW-1:HalfW] : dword[HalfW-1:0];
  assign old_value = size64_i ? dword : {{HalfW{1'b0}}, old_half};
  assign operand = size64_i ? operand_i : {{HalfW{1'b0}}, operand_i[HalfW-1:0]};
  assign compare = size64_i ? compare_i : {{HalfW{1'b0}}, compare_i[HalfW-1:0]};

  // Arithmetic. The add is written out as a Kogge-Stone prefix, because the
  // synthesis script's ABC pass turns a plain + into a 64-stage ripple chain,
  // and the sum feeds the same-word forward into the next cycle's atomic.
  always_comb begin
    logic [WordW-1:0] carry_generate;
    logic [WordW-1:0] carry_propagate;
    logic [WordW-1:0] next_generate;
    logic [WordW-1:0] next_propagate;
    carry_generate  = old_value & operand;
    carry_propagate = old_value ^ operand;
    for (int unsigned span = 1; span < WordW; span = span * 2) begin
      next_generate  = carry_generate;
      next_propagate = carry_propagate;
      for (int unsigned i = span; i < WordW; i++) begin
        next_generate[i]  = carry_generate[i] | (carry_propagate[i] & carry_generate[i-span]);
        next_propagate[i] = carry_propagate[i] & carry_propagate[i-span];
      end
      carry_generate  = next_generate;
      carry_propagate = next_propagate;
    end
    sum = old_value ^ operand ^ {carry_generate[WordW-2:0], 1'b0};
  end

  always_comb begin
    if (size64_i) begin
      signed_less = $signed(old_value) < $signed(operand);
    end else begin
      signed_less = $signed(old_value[HalfW-1:0]) < $signed(operand[HalfW-1:0]);
    end
  end

  assign unsigned_less = old_value < operand;

  always_comb begin
    unique case (amo_i)
      RZ_AMO_STORE, RZ_AMO_XCHG: result = operand;
      RZ_AMO_ADD: result = sum;
      RZ_AMO_SMIN: result = signed_less ? old_value : operand;
      RZ_AMO_SMAX: result = signed_less ? operand : old_value;
      RZ_AMO_UMIN: result = unsigned_less ? old_value : operand;
      RZ_AMO_UMAX: result = unsigned_less ? operand : old_value;
      RZ_AMO_CAS: result = (old_value == compare) ? operand : old_value;
      default: result = old_value;
    endcase
  end

  // Merge back
  always_comb begin
    if (size64_i) new_dword = result;
    else if (offset_i[2]) new_dword = {result[HalfW-1:0], dword[HalfW-1:0]};
    else new_dword = {dword[WordW-1:HalfW], result[HalfW-1:0]};
  end

  always_comb begin
    line_o = line_i;
    for (int unsigned i = 0; i < Dwords; i++) begin
      if (offset_i[5:3] == 3'(i)) line_o[i*WordW+:WordW] = new_dword;
    end
  end

  assign old_o = old_value;

endmodule
