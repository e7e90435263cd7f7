// Dual-path IEEE 754 adder of the atomic ALU, round to nearest even, with
// subnormals kept and every NaN result replaced by the default quiet NaN.
// The far path aligns the smaller operand and needs at most a one-bit
// normalisation, which it folds into compound rounding. The near path takes
// effective subtractions with exponents at most one apart, predicts the
// leading zeros beside the subtraction and shifts without rounding.
module rl_l2_atom_fadd #(
  parameter  int unsigned EXP_W  = 8,
  parameter  int unsigned FRAC_W = 23,
  localparam int unsigned FMT_W  = 1 + EXP_W + FRAC_W
) (
  input  logic [FMT_W-1:0] i_a,
  input  logic [FMT_W-1:0] i_b,
  output logic [FMT_W-1:0] o_sum
);

  localparam int unsigned SIG_W = FRAC_W + 1;
  localparam int unsigned FAR_W = SIG_W + 3;
  localparam int unsigned NEAR_W = SIG_W + 1;
  localparam int unsigned CNT_W = $clog2(NEAR_W + 1);
  localparam int unsigned LZC_W = 2 ** CNT_W;
  localparam int unsigned LOW_W = 3;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // Half-ulp injections into the low bits of the far sum, for a result in
  // [1, 2) and for one that carries into [2, 4). A subtraction adds one more
  // to complete the two's complement of the small operand.
  localparam logic [LOW_W-1:0] INJECT_ADD = 3'd2;
  localparam logic [LOW_W-1:0] INJECT_ADD_CARRY = 3'd4;
  localparam logic [LOW_W-1:0] INJECT_SUB = 3'd3;
  localparam logic [LOW_W-1:0] INJECT_SUB_CARRY = 3'd5;

  localparam logic [FMT_W-1:0] DEFAULT_NAN = {1'b0, EXP_MAX, 1'b1, {(FRAC_W - 1) {1'b0}}};

  logic               sign_a;
  logic               sign_b;
  logic [  EXP_W-1:0] exp_a;
  logic [  EXP_W-1:0] exp_b;
  logic [ FRAC_W-1:0] frac_a;
  logic [ FRAC_W-1:0] frac_b;
  logic [  EXP_W-1:0] eff_exp_a;
  logic [  EXP_W-1:0] eff_exp_b;
  logic [  SIG_W-1:0] sig_a;
  logic [  SIG_W-1:0] sig_b;
  logic               eff_sub;

  logic               nan_a;
  logic               nan_b;
  logic               inf_a;
  logic               inf_b;
  logic               out_nan;
  logic               out_inf;
  logic               inf_sign;

  logic [    EXP_W:0] diff_ab;
  logic [    EXP_W:0] diff_ba;
  logic               swap;
  logic               near_range;
  logic [  FAR_W-1:0] place_a;
  logic [  FAR_W-1:0] place_b;
  logic [2*FAR_W-1:0] shift_a;
  logic [2*FAR_W-1:0] shift_b;
  logic [  FAR_W-1:0] align_a;
  logic [  FAR_W-1:0] align_b;
  logic [  FAR_W-1:0] far_big;
  logic [  FAR_W-1:0] far_small;
  logic [  FAR_W-1:0] far_addend;
  logic [    LOW_W:0] big_low;
  logic [    LOW_W:0] addend_low;
  logic [  SIG_W-1:0] big_high;
  logic [  SIG_W-1:0] addend_high;
  logic [  LOW_W-1:0] inject;
  logic [  LOW_W-1:0] inject_carry;
  logic [    LOW_W:0] low_sum;
  logic [    LOW_W:0] low_sum_carry;
  logic [  SIG_W-1:0] upper;
  logic [  SIG_W-1:0] upper_plus_one;
  logic [  SIG_W-1:0] far_sig;
  logic [ FRAC_W-1:0] far_sig_carry;
  logic               far_carry;
  logic               far_hidden;
  logic [ FRAC_W-1:0] round_frac;
  logic [ FRAC_W-1:0] round_frac_carry;
  logic [  EXP_W-1:0] exp_big;
  logic [  EXP_W-1:0] far_base;
  logic [  EXP_W-1:0] far_exp;
  logic [ FRAC_W-1:0] far_frac;
  logic               far_inf;
  logic               far_sign;
  logic [  FMT_W-1:0] far_sum;

  logic [        1:0] low_dist;
  logic               a_ahead;
  logic               b_ahead;
  logic [ NEAR_W-1:0] near_a;
  logic [ NEAR_W-1:0] near_b;
  logic [   NEAR_W:0] near_diff_ab;
  logic [ NEAR_W-1:0] near_diff_ba;
  logic               near_neg;
  logic [  EXP_W-1:0] near_base;
  logic [ NEAR_W-1:0] limit_mark;
  logic [ NEAR_W-1:0] lead_ab;
  logic [ NEAR_W-1:0] lead_ba;
  logic [  CNT_W-1:0] count_ab;
  logic [  CNT_W-1:0] count_ba;
  logic [  CNT_W-1:0] count;
  logic [ NEAR_W-1:0] near_diff;
  logic [ NEAR_W-1:0] near_shift;
  logic               near_msb;
  logic               near_limited;
  logic               near_keep;
  logic [ FRAC_W-1:0] near_frac;
  logic [  EXP_W-1:0] near_exp;
  logic               near_zero;
  logic               near_sign;
  logic               near_pick;
  logic [  FMT_W-1:0] near_sum;

  // Leading ones of a - b for a > b, placed at the true position or one above
  function automatic logic [NEAR_W-1:0] lead_of(input logic [NEAR_W-1:0] a,
                                                input logic [NEAR_W-1:0] b);
    logic [NEAR_W-1:0] below_a;
    logic [NEAR_W-1:0] below_b;
    below_a = {a[NEAR_W-2:0], 1'b0};
    below_b = {b[NEAR_W-2:0], 1'b0};
    return (a ^ b) & (below_a | ~below_b);
  endfunction

  // Leading-zero count as a tree over a power-of-two width
  function automatic logic [CNT_W-1:0] lzc(input logic [LZC_W-1:0] bits);
    logic [CNT_W-1:0] node_count[LZC_W];
    logic             node_valid[LZC_W];
    for (int unsigned node = 0; node < LZC_W; node++) begin
      node_valid[node] = bits[LZC_W-1-node];
      node_count[node] = '0;
    end
    for (int unsigned level = 1; level <= CNT_W; level++) begin
      for (int unsigned node = 0; node < (LZC_W >> level); node++) begin
        if (node_valid[2*node]) begin
          node_count[node] = node_count[2*node];
        end else begin
          node_count[node] = node_count[2*node+1] | CNT_W'(1 << (level - 1));
        end
        node_valid[node] = node_valid[2*node] | node_valid[2*node+1];
      end
    end
    return node_count[0];
  endfunction

  // Operand fields
  assign {sign_a, exp_a, frac_a} = i_a;
  assign {sign_b, exp_b, frac_b} = i_b;

  always_comb begin
    eff_exp_a = {exp_a[EXP_W-1:1], exp_a[0] | (exp_a == '0)};
    eff_exp_b = {exp_b[EXP_W-1:1], exp_b[0] | (exp_b == '0)};
    sig_a     = {exp_a != '0, frac_a};
    sig_b     = {exp_b != '0, frac_b};
    eff_sub   = sign_a ^ sign_b;
  end

  // Infinities and NaNs
  always_comb begin
    nan_a    = (exp_a == EXP_MAX) && (frac_a != '0);
    nan_b    = (exp_b == EXP_MAX) && (frac_b != '0);
    inf_a    = (exp_a == EXP_MAX) && (frac_a == '0);
    inf_b    = (exp_b == EXP_MAX) && (frac_b == '0);
    out_nan  = nan_a || nan_b || (inf_a && inf_b && eff_sub);
    out_inf  = inf_a || inf_b;
    inf_sign = inf_a ? sign_a : sign_b;
  end

  // Far path: exponent difference
  always_comb begin
    diff_ab    = {1'b0, eff_exp_a} - {1'b0, eff_exp_b};
    diff_ba    = {1'b0, eff_exp_b} - {1'b0, eff_exp_a};
    swap       = diff_ab[EXP_W];
    near_range = (diff_ab == '0) || (diff_ab == (EXP_W + 1)'(1)) || (diff_ba == (EXP_W + 1)'(1));
  end

  // Far path: alignment
  // A subtraction places both significands one bit higher, so that its
  // result lands in the same window as a sum and needs the same one-bit
  // normalisation. Both operands are shifted before the swap is known.
  always_comb begin
    place_a   = eff_sub ? {sig_a, 3'b000} : {1'b0, sig_a, 2'b00};
    place_b   = eff_sub ? {sig_b, 3'b000} : {1'b0, sig_b, 2'b00};
    shift_a   = {place_a, {FAR_W{1'b0}}} >> diff_ba[EXP_W-1:0];
    shift_b   = {place_b, {FAR_W{1'b0}}} >> diff_ab[EXP_W-1:0];
    align_a   = {shift_a[2*FAR_W-1:FAR_W+1], shift_a[FAR_W] | (shift_a[FAR_W-1:0] != '0)};
    align_b   = {shift_b[2*FAR_W-1:FAR_W+1], shift_b[FAR_W] | (shift_b[FAR_W-1:0] != '0)};
    far_big   = swap ? place_b : place_a;
    far_small = swap ? align_a : align_b;
  end

  // Far path: compound add with rounding injected
  // The low three bits add the half-ulp for both normalisations, and their
  // carry picks the upper sum or the upper sum plus one.
  always_comb begin
    far_addend     = eff_sub ? ~far_small : far_small;
    big_low        = {1'b0, far_big[LOW_W-1:0]};
    addend_low     = {1'b0, far_addend[LOW_W-1:0]};
    big_high       = far_big[FAR_W-1:LOW_W];
    addend_high    = far_addend[FAR_W-1:LOW_W];
    inject         = eff_sub ? INJECT_SUB : INJECT_ADD;
    inject_carry   = eff_sub ? INJECT_SUB_CARRY : INJECT_ADD_CARRY;
    low_sum        = big_low + addend_low + {1'b0, inject};
    low_sum_carry  = big_low + addend_low + {1'b0, inject_carry};
    upper          = big_high + addend_high;
    upper_plus_one = SIG_W'(({big_high, 1'b1} + {addend_high, 1'b1}) >> 1);
    far_sig        = low_sum[LOW_W] ? upper_plus_one : upper;
    far_sig_carry  = low_sum_carry[LOW_W] ? upper_plus_one[FRAC_W-1:0] : upper[FRAC_W-1:0];
    far_carry      = far_sig[SIG_W-1];
    far_hidden     = far_sig[SIG_W-2];
  end

  // Far path: normalise and break ties to even
  always_comb begin
    round_frac          = {far_sig[FRAC_W-2:0], low_sum[LOW_W-1]};
    round_frac[0]       = round_frac[0] && (low_sum[LOW_W-2:0] != '0);
    round_frac_carry    = far_sig_carry;
    round_frac_carry[0] = round_frac_carry[0] && (low_sum_carry[LOW_W-1:0] != '0);
    far_frac            = far_carry ? round_frac_carry : round_frac;
  end

  // Far path: exponent and overflow
  always_comb begin
    exp_big  = swap ? eff_exp_b : eff_exp_a;
    far_base = exp_big - EXP_W'(eff_sub);
    if (far_carry) begin
      far_exp = far_base + 1'b1;
    end else if (far_hidden) begin
      far_exp = far_base;
    end else begin
      far_exp = far_base - 1'b1;
    end
    far_inf  = far_carry && (far_base == EXP_MAX - 1'b1);
    far_sign = swap ? sign_b : sign_a;
    far_sum  = far_inf ? {far_sign, EXP_MAX, {FRAC_W{1'b0}}} : {far_sign, far_exp, far_frac};
  end

  // Near path: operand order from the low exponent bits
  // Within a distance of one, the two low exponent bits tell which operand
  // is ahead. When the distance is larger the near result is not used.
  always_comb begin
    low_dist = eff_exp_a[1:0] - eff_exp_b[1:0];
    a_ahead = (low_dist == 2'd1);
    b_ahead = (low_dist == 2'd3);
    near_a = a_ahead ? {sig_a, 1'b0} : {1'b0, sig_a};
    near_b = b_ahead ? {sig_b, 1'b0} : {1'b0, sig_b};
    near_diff_ab = {1'b0, near_a} - {1'b0, near_b};
    near_diff_ba = near_b - near_a;
    near_neg = near_diff_ab[NEAR_W];
  end

  // Near path: leading-zero anticipation
  // A mark at the smaller exponent stops the shift where the result turns
  // subnormal. Both orders are predicted, and the sign picks one count.
  always_comb begin
    near_base = a_ahead ? eff_exp_b : eff_exp_a;
    for (int unsigned position = 0; position < NEAR_W; position++) begin
      limit_mark[position] = ({1'b0, near_base} == (EXP_W + 1)'(NEAR_W - 1 - position));
    end
    lead_ab  = lead_of(near_a, near_b) | limit_mark;
    lead_ba  = lead_of(near_b, near_a) | limit_mark;
    count_ab = lzc({lead_ab, 1'b1, {(LZC_W - NEAR_W - 1) {1'b0}}});
    count_ba = lzc({lead_ba, 1'b1, {(LZC_W - NEAR_W - 1) {1'b0}}});
  end

  // Near path: normalise
  // The prediction can be one short, which shows as a clear top bit after
  // the shift and costs one more position, unless the mark set the count.
  always_comb begin
    near_diff    = near_neg ? near_diff_ba : near_diff_ab[NEAR_W-1:0];
    count        = near_neg ? count_ba : count_ab;
    near_shift   = near_diff << count;
    near_msb     = near_shift[NEAR_W-1];
    near_limited = ({{(EXP_W - CNT_W) {1'b0}}, count} == near_base);
    near_keep    = near_msb || near_limited;
    near_frac    = near_keep ? near_shift[FRAC_W:1] : near_shift[FRAC_W-1:0];
    near_exp     = near_base - EXP_W'(count) + EXP_W'(near_msb);
    near_zero    = (near_a == near_b);
    near_sign    = near_neg ? sign_b : sign_a;
    near_sum     = {near_sign, near_exp, near_frac};
    near_pick    = eff_sub && near_range && !near_diff[NEAR_W-1];
  end

  // Result
  always_comb begin
    if (out_nan) begin
      o_sum = DEFAULT_NAN;
    end else if (out_inf) begin
      o_sum = {inf_sign, EXP_MAX, {FRAC_W{1'b0}}};
    end else if (near_pick) begin
      o_sum = near_zero ? '0 : near_sum;
    end else begin
      o_sum = far_sum;
    end
  end

`ifndef SYNTHESIS
  // Path invariants, checked once the inputs have settled
  logic finite;
  logic near_hidden;
  logic near_lost;
  logic nan_sum;
  assign finite      = !out_nan && !out_inf;
  assign near_hidden = near_keep ? near_shift[NEAR_W-1] : near_shift[NEAR_W-2];
  assign near_lost   = near_keep && near_shift[0];
  assign nan_sum     = (o_sum[FMT_W-2-:EXP_W] == EXP_MAX) && (o_sum[FRAC_W-1:0] != '0);

  a_near_hidden :
  assert final (!(finite && near_pick && !near_zero) || (near_hidden == (near_exp != '0)))
  else $error("rl_l2_atom_fadd: near result not normalised");

  a_near_exact :
  assert final (!(finite && near_pick && !near_zero) || !near_lost)
  else $error("rl_l2_atom_fadd: near result lost a bit");

  a_far_hidden :
  assert final (!(finite && !near_pick) || far_inf || far_carry || (far_hidden == (far_exp != '0)))
  else $error("rl_l2_atom_fadd: far result not normalised");

  a_nan_default :
  assert final (!nan_sum || (o_sum == DEFAULT_NAN))
  else $error("rl_l2_atom_fadd: NaN result is not the default NaN");
`endif

endmodule
