// System-scope unit: the host window registers toward the banks, the window
// generation with its advance handshake and sweeps (rl_sys_gen), and the host
// manager port shared by the four banks (rl_mem_mux). Everything toward the
// banks is registered once. A held WIN_CTRL write is let go only after the
// hold has had time to reach every bank and the banks report no window
// traffic.
module rl_sys
  import rl_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Registers
    input  logic     [ LADDR_W-1:0]            i_window_base,
    input  logic     [ LADDR_W-1:0]            i_window_limit,
    input  logic                               i_window_enable,
    input  logic                               i_window_hold,
    output logic                               o_window_idle,
    output logic     [L2_GEN_W-1:0]            o_generation,
    output logic     [  N_BANK-1:0]            o_sweep_active,
    output logic                               o_advance_wait,
    // Tiles
    input  logic     [    N_CU-1:0]            i_sys_acq_req,
    output logic     [    N_CU-1:0]            o_sys_acq_done,
    // Banks
    output logic     [ LADDR_W-1:0]            o_window_base,
    output logic     [ LADDR_W-1:0]            o_window_limit,
    output logic                               o_window_enable,
    output logic                               o_window_hold,
    input  logic     [  N_BANK-1:0]            i_window_busy,
    output logic     [L2_GEN_W-1:0]            o_gen,
    output logic                               o_sweep_start,
    output logic                               o_scrub_urgent,
    input  logic     [  N_BANK-1:0]            i_sweep_active,
    input  logic     [  N_BANK-1:0]            i_sweep_done,
    input  logic     [  N_BANK-1:0][N_GEN-1:0] i_gen_held,
    input  logic     [  N_BANK-1:0]            i_wt_err_valid,
    input  err_evt_t [  N_BANK-1:0]            i_wt_err,
    output logic                               o_err_valid,
    output err_evt_t                           o_err,
    // Banks' host channels
    input  logic     [  N_BANK-1:0]            i_bank_ar_valid,
    input  axi_ax_t  [  N_BANK-1:0]            i_bank_ar,
    output logic     [  N_BANK-1:0]            o_bank_ar_ready,
    output logic     [  N_BANK-1:0]            o_bank_r_valid,
    output axi_r_t                             o_bank_r,
    input  logic     [  N_BANK-1:0]            i_bank_r_ready,
    input  logic     [  N_BANK-1:0]            i_bank_aw_valid,
    input  axi_ax_t  [  N_BANK-1:0]            i_bank_aw,
    output logic     [  N_BANK-1:0]            o_bank_aw_ready,
    input  logic     [  N_BANK-1:0]            i_bank_w_valid,
    input  axi_w_t   [  N_BANK-1:0]            i_bank_w,
    output logic     [  N_BANK-1:0]            o_bank_w_ready,
    output logic     [  N_BANK-1:0]            o_bank_b_valid,
    output axi_b_t                             o_bank_b,
    input  logic     [  N_BANK-1:0]            i_bank_b_ready,
    // Host manager port
    output logic                               o_host_ar_valid,
    output axi_ax_t                            o_host_ar,
    input  logic                               i_host_ar_ready,
    input  logic                               i_host_r_valid,
    input  axi_r_t                             i_host_r,
    output logic                               o_host_r_ready,
    output logic                               o_host_aw_valid,
    output axi_ax_t                            o_host_aw,
    input  logic                               i_host_aw_ready,
    output logic                               o_host_w_valid,
    output axi_w_t                             o_host_w,
    input  logic                               i_host_w_ready,
    input  logic                               i_host_b_valid,
    input  axi_b_t                             i_host_b,
    output logic                               o_host_b_ready
);

  // Cycles of hold before a low busy is trusted. The last window pass a bank
  // decides without the hold shows in our busy register four cycles after the
  // hold rose (our hold register, the bank's input register, P3, the bank's
  // busy register). The two spare cycles also cover a bank that checks the
  // hold at P1.
  localparam int unsigned HOLD_SETTLE = 6;
  localparam int unsigned HOLD_CNT_W = $clog2(HOLD_SETTLE + 1);

  // The hold toward the banks outlasts the enable change by two cycles. A
  // bank decodes the window at P1 and decides at P2, so a pass decoded under
  // the old enable would otherwise be decided after the hold fell.
  localparam int unsigned HOLD_TAIL = 2;

  // Window registers toward the banks
  logic     [   LADDR_W-1:0] window_base_r;
  logic     [   LADDR_W-1:0] window_limit_r;
  logic                      window_enable_r;
  logic                      window_hold_r;
  logic     [ HOLD_TAIL-1:0] hold_tail_r;

  // Hold and idle
  logic     [HOLD_CNT_W-1:0] hold_count_r;
  logic                      hold_settled;
  logic     [    N_BANK-1:0] busy_r;

  // Status and errors
  logic     [    N_BANK-1:0] sweep_active_r;
  logic     [    N_BANK-1:0] wt_err_valid_r;
  err_evt_t [    N_BANK-1:0] wt_err_r;
  logic     [    BANK_W-1:0] err_bank;
  logic                      err_valid_r;
  err_evt_t                  err_r;

  // Advance state
  logic                      advance_wait;

  // Window registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_base_r   <= '0;
      window_limit_r  <= '0;
      window_enable_r <= 1'b0;
      window_hold_r   <= 1'b0;
    end else begin
      window_base_r   <= i_window_base;
      window_limit_r  <= i_window_limit;
      window_enable_r <= i_window_enable;
      window_hold_r   <= i_window_hold;
    end
  end

  assign o_window_base   = window_base_r;
  assign o_window_limit  = window_limit_r;
  assign o_window_enable = window_enable_r;
  assign o_window_hold   = window_hold_r || (hold_tail_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_tail_r <= '0;
    end else begin
      hold_tail_r <= {hold_tail_r[HOLD_TAIL-2:0], window_hold_r};
    end
  end

  // Idle once the hold has been seen long enough and no bank is busy
  assign hold_settled    = (hold_count_r == HOLD_CNT_W'(HOLD_SETTLE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_count_r <= '0;
      busy_r       <= '0;
    end else begin
      busy_r <= i_window_busy;
      if (!i_window_hold) begin
        hold_count_r <= '0;
      end else if (!hold_settled) begin
        hold_count_r <= hold_count_r + 1'b1;
      end
    end
  end

  assign o_window_idle = i_window_hold && hold_settled && (busy_r == '0);

  // Generation, advances and sweeps
  rl_sys_gen u_gen (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_acq_req     (i_sys_acq_req),
      .o_acq_done    (o_sys_acq_done),
      .o_gen         (o_gen),
      .o_advance_wait(advance_wait),
      .o_sweep_start (o_sweep_start),
      .i_sweep_done  (i_sweep_done),
      .i_gen_held    (i_gen_held)
  );

  assign o_generation   = o_gen;
  assign o_advance_wait = advance_wait;
  assign o_scrub_urgent = advance_wait;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_active_r <= '0;
    end else begin
      sweep_active_r <= i_sweep_active;
    end
  end

  assign o_sweep_active = sweep_active_r;

  // Write-through errors. The host port returns one B a cycle, so at most one
  // bank reports at a time; the lowest bank would win otherwise.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_err_valid_r <= '0;
    end else begin
      wt_err_valid_r <= i_wt_err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wt_err_r <= i_wt_err;
  end

  always_comb begin
    err_bank = '0;
    for (int bank = N_BANK - 1; bank >= 0; bank--) begin
      if (wt_err_valid_r[bank]) begin
        err_bank = BANK_W'(bank);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_r       <= '0;
    end else begin
      err_valid_r <= wt_err_valid_r != '0;
      err_r       <= wt_err_r[err_bank];
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // Host port
  rl_mem_mux #(
      .N_SOURCE(N_BANK),
      .ID_W    (HOST_ID_W)
  ) u_host (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ar_valid  (i_bank_ar_valid),
      .i_ar        (i_bank_ar),
      .o_ar_ready  (o_bank_ar_ready),
      .o_r_valid   (o_bank_r_valid),
      .o_r         (o_bank_r),
      .i_r_ready   (i_bank_r_ready),
      .i_aw_valid  (i_bank_aw_valid),
      .i_aw        (i_bank_aw),
      .o_aw_ready  (o_bank_aw_ready),
      .i_w_valid   (i_bank_w_valid),
      .i_w         (i_bank_w),
      .o_w_ready   (o_bank_w_ready),
      .o_b_valid   (o_bank_b_valid),
      .o_b         (o_bank_b),
      .i_b_ready   (i_bank_b_ready),
      .o_m_ar_valid(o_host_ar_valid),
      .o_m_ar      (o_host_ar),
      .i_m_ar_ready(i_host_ar_ready),
      .i_m_r_valid (i_host_r_valid),
      .i_m_r       (i_host_r),
      .o_m_r_ready (o_host_r_ready),
      .o_m_aw_valid(o_host_aw_valid),
      .o_m_aw      (o_host_aw),
      .i_m_aw_ready(i_host_aw_ready),
      .o_m_w_valid (o_host_w_valid),
      .o_m_w       (o_host_w),
      .i_m_w_ready (i_host_w_ready),
      .i_m_b_valid (i_host_b_valid),
      .i_m_b       (i_host_b),
      .o_m_b_ready (o_host_b_ready)
  );

`ifndef SYNTHESIS
  // Low in the first cycle after reset, when $past still returns the cycle
  // before the reset edge. Checks that look back a cycle take it into their
  // antecedent, because a disable condition is not sampled.
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r <= 1'b0;
    end else begin
      past_valid_r <= 1'b1;
    end
  end

  a_idle_under_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_window_idle |-> window_hold_r && (busy_r == '0))
  else $error("rl_sys: window idle reported without a settled hold");

  a_idle_not_at_rise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && $rose(i_window_hold) |-> !o_window_idle)
  else $error("rl_sys: window idle in the cycle the hold rose");

  a_window_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_enable_r |=> $stable(
      window_base_r
  ) && $stable(
      window_limit_r
  ))
  else $error("rl_sys: window base or limit changed while enabled");

  a_enable_under_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && !$stable(window_enable_r) |-> $past(window_hold_r))
  else $error("rl_sys: window enable changed toward the banks without a hold");

  a_one_wt_err :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wt_err_valid_r))
  else $error("rl_sys: write-through errors of two banks in one cycle");

  a_wt_err_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_valid_r |-> (err_r.cause == ERR_HOST_WR))
  else $error("rl_sys: write-through error with a cause other than HOST_WRITE");
`endif

endmodule
