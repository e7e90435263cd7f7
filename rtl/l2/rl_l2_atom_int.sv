// Integer operations of the atomic ALU on one 32- or 64-bit word
module rl_l2_atom_int
  import rl_pkg::*;
#(
  localparam int unsigned WORD_W = 64,
  localparam int unsigned HALF_W = WORD_W / 2
) (
  input  logic [       3:0] i_aop,
  input  logic              i_asize,
  input  logic [WORD_W-1:0] i_old,
  input  logic [WORD_W-1:0] i_operand,
  input  logic [WORD_W-1:0] i_compare,
  output logic [WORD_W-1:0] o_result
);

  logic              wide;
  logic              signed_cmp;
  logic [WORD_W-1:0] old_ext;
  logic [WORD_W-1:0] operand_ext;
  logic [  WORD_W:0] old_minus_operand;
  logic              old_less;
  logic              cas_hit;
  logic [WORD_W-1:0] result;

  // Operand widening
  // A 32-bit compare sign- or zero-extends both words so that one 64-bit
  // comparator serves both sizes. The top bits are then flipped for a
  // signed compare, which makes it an unsigned one.
  always_comb begin
    wide = (i_asize == ASIZE_64);
    signed_cmp = (i_aop == AOP_SMIN) || (i_aop == AOP_SMAX);
    old_ext = wide ? i_old : {{HALF_W{signed_cmp && i_old[HALF_W-1]}}, i_old[HALF_W-1:0]};
    operand_ext = wide ? i_operand : {{HALF_W{signed_cmp && i_operand[HALF_W-1]}},
                                      i_operand[HALF_W-1:0]};
    old_ext[WORD_W-1] = old_ext[WORD_W-1] ^ signed_cmp;
    operand_ext[WORD_W-1] = operand_ext[WORD_W-1] ^ signed_cmp;
  end

  // Compare
  always_comb begin
    old_minus_operand = {1'b0, old_ext} - {1'b0, operand_ext};
    old_less = old_minus_operand[WORD_W];
    cas_hit  = (i_old[HALF_W-1:0] == i_compare[HALF_W-1:0]) &&
               (!wide || (i_old[WORD_W-1:HALF_W] == i_compare[WORD_W-1:HALF_W]));
  end

  // Operation
  always_comb begin
    case (i_aop)
      AOP_ADD:  result = i_old + i_operand;
      AOP_SMIN: result = old_less ? i_old : i_operand;
      AOP_SMAX: result = old_less ? i_operand : i_old;
      AOP_UMIN: result = old_less ? i_old : i_operand;
      AOP_UMAX: result = old_less ? i_operand : i_old;
      AOP_AND:  result = i_old & i_operand;
      AOP_OR:   result = i_old | i_operand;
      AOP_XOR:  result = i_old ^ i_operand;
      AOP_XCHG: result = i_operand;
      AOP_CAS:  result = cas_hit ? i_operand : i_old;
      default:  result = i_old;
    endcase
    o_result = wide ? result : {{HALF_W{1'b0}}, result[HALF_W-1:0]};
  end

`ifndef SYNTHESIS
  a_narrow_upper_zero :
  assert final (wide || (o_result[WORD_W-1:HALF_W] == '0))
  else $error("rl_l2_atom_int: 32-bit result with upper half set");
`endif

endmodule
