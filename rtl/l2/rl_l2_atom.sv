// Atomic ALU of one L2 bank. The old word comes from the array, or from the
// result register when the atomic just ahead wrote the same word, and the
// result is registered for the sector merge and for the next atomic. FP32,
// the two FP16 lanes and the integer operations run side by side, and a
// small mux picks one, so the loop from the register back to itself is one
// cycle and one word wide.
module rl_l2_atom
  import rl_pkg::*;
#(
  localparam int unsigned WORD_W = 64,
  localparam int unsigned HALF_W = WORD_W / 2,
  localparam int unsigned LANE_W = HALF_W / 2
) (
  input  logic              i_clk,
  // The ALU holds no control state, so only the assertions use the reset.
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic              i_rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic              i_valid,
  input  logic [       3:0] i_aop,
  input  logic              i_asize,
  input  logic              i_forward,
  input  logic [WORD_W-1:0] i_array_word,
  input  logic [WORD_W-1:0] i_operand,
  input  logic [WORD_W-1:0] i_compare,
  output logic [WORD_W-1:0] o_old,
  output logic [WORD_W-1:0] o_result
);

  localparam int unsigned FP32_EXP_W = 8;
  localparam int unsigned FP32_FRAC_W = 23;
  localparam int unsigned FP16_EXP_W = 5;
  localparam int unsigned FP16_FRAC_W = 10;

  logic [WORD_W-1:0] old_word;
  logic [WORD_W-1:0] int_result;
  logic [HALF_W-1:0] fp32_result;
  logic [LANE_W-1:0] fp16_low_result;
  logic [LANE_W-1:0] fp16_high_result;
  logic              pick_fp32;
  logic              pick_fp16;
  logic              pick_int;
  logic [WORD_W-1:0] result_nxt;
  logic [WORD_W-1:0] result_r;

  // Old word
  assign old_word = i_forward ? result_r : i_array_word;
  assign o_old    = old_word;

  // Operation units
  rl_l2_atom_int u_int (
    .i_aop    (i_aop),
    .i_asize  (i_asize),
    .i_old    (old_word),
    .i_operand(i_operand),
    .i_compare(i_compare),
    .o_result (int_result)
  );

  rl_l2_atom_fadd #(
    .EXP_W (FP32_EXP_W),
    .FRAC_W(FP32_FRAC_W)
  ) u_fadd32 (
    .i_a  (old_word[HALF_W-1:0]),
    .i_b  (i_operand[HALF_W-1:0]),
    .o_sum(fp32_result)
  );

  rl_l2_atom_fadd #(
    .EXP_W (FP16_EXP_W),
    .FRAC_W(FP16_FRAC_W)
  ) u_fadd16_low (
    .i_a  (old_word[LANE_W-1:0]),
    .i_b  (i_operand[LANE_W-1:0]),
    .o_sum(fp16_low_result)
  );

  rl_l2_atom_fadd #(
    .EXP_W (FP16_EXP_W),
    .FRAC_W(FP16_FRAC_W)
  ) u_fadd16_high (
    .i_a  (old_word[HALF_W-1:LANE_W]),
    .i_b  (i_operand[HALF_W-1:LANE_W]),
    .o_sum(fp16_high_result)
  );

  // Result select
  // The select and the hold come from the inputs early in the cycle, so
  // the late adder outputs only pass an AND-OR at the end.
  always_comb begin
    pick_fp32 = i_valid && (i_aop == AOP_FADD32);
    pick_fp16 = i_valid && (i_aop == AOP_FADD16X2);
    pick_int = i_valid && !pick_fp32 && !pick_fp16;
    result_nxt = ({WORD_W{pick_fp32}} & {{HALF_W{1'b0}}, fp32_result}) |
                 ({WORD_W{pick_fp16}} & {{HALF_W{1'b0}}, fp16_high_result, fp16_low_result}) |
                 ({WORD_W{pick_int}} & int_result) |
                 ({WORD_W{!i_valid}} & result_r);
  end

  // Result register, data only
  always_ff @(posedge i_clk) begin
    result_r <= result_nxt;
  end

  assign o_result = result_r;

`ifndef SYNTHESIS
  logic       filled_r;
  logic [5:0] controls;

  assign controls = {i_aop, i_asize, i_forward};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r <= 1'b0;
    end else if (i_valid) begin
      filled_r <= 1'b1;
    end
  end

  a_aop_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_aop <= AOP_FADD16X2))
  else $error("rl_l2_atom: reserved atomic operation");

  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !$isunknown(controls))
  else $error("rl_l2_atom: unknown control input");

  a_forward_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_valid && i_forward) |-> filled_r)
  else $error("rl_l2_atom: forward before any result");

  a_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |=> $stable(o_result))
  else $error("rl_l2_atom: result changed without an atomic");

  a_narrow_upper_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_valid && ((i_asize == ASIZE_32) || (i_aop == AOP_FADD32) ||
                                (i_aop == AOP_FADD16X2))) |=> (o_result[WORD_W-1:HALF_W] == '0))
  else $error("rl_l2_atom: 32-bit result with upper half set");
`endif

endmodule
