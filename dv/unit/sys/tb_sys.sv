// rl_sys with its struct arrays as flat vectors for the cocotb testbench
module tb_sys
  import rl_pkg::*;
#(
    localparam int unsigned AX_W  = $bits(axi_ax_t),
    localparam int unsigned W_W   = $bits(axi_w_t),
    localparam int unsigned R_W   = $bits(axi_r_t),
    localparam int unsigned B_W   = $bits(axi_b_t),
    localparam int unsigned ERR_W = $bits(err_evt_t)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // Registers
    input  logic [     LADDR_W-1:0] window_base,
    input  logic [     LADDR_W-1:0] window_limit,
    input  logic                    window_enable,
    input  logic                    window_hold,
    output logic                    window_idle,
    output logic [    L2_GEN_W-1:0] generation,
    output logic [      N_BANK-1:0] sweep_active,
    output logic                    advance_wait,
    // Tiles
    input  logic [        N_CU-1:0] sys_acq_req,
    output logic [        N_CU-1:0] sys_acq_done,
    // Banks
    output logic [     LADDR_W-1:0] bank_window_base,
    output logic [     LADDR_W-1:0] bank_window_limit,
    output logic                    bank_window_enable,
    output logic                    bank_window_hold,
    input  logic [      N_BANK-1:0] window_busy,
    output logic [    L2_GEN_W-1:0] gen,
    output logic                    sweep_start,
    output logic                    scrub_urgent,
    input  logic [      N_BANK-1:0] bank_sweep_active,
    input  logic [      N_BANK-1:0] sweep_done,
    input  logic [N_BANK*N_GEN-1:0] gen_held,
    input  logic [      N_BANK-1:0] wt_err_valid,
    input  logic [N_BANK*ERR_W-1:0] wt_err,
    output logic                    err_valid,
    output logic [       ERR_W-1:0] err,
    // Banks' host channels
    input  logic [      N_BANK-1:0] bank_ar_valid,
    input  logic [ N_BANK*AX_W-1:0] bank_ar,
    output logic [      N_BANK-1:0] bank_ar_ready,
    output logic [      N_BANK-1:0] bank_r_valid,
    output logic [         R_W-1:0] bank_r,
    input  logic [      N_BANK-1:0] bank_r_ready,
    input  logic [      N_BANK-1:0] bank_aw_valid,
    input  logic [ N_BANK*AX_W-1:0] bank_aw,
    output logic [      N_BANK-1:0] bank_aw_ready,
    input  logic [      N_BANK-1:0] bank_w_valid,
    input  logic [  N_BANK*W_W-1:0] bank_w,
    output logic [      N_BANK-1:0] bank_w_ready,
    output logic [      N_BANK-1:0] bank_b_valid,
    output logic [         B_W-1:0] bank_b,
    input  logic [      N_BANK-1:0] bank_b_ready,
    // Host manager port
    output logic                    host_ar_valid,
    output logic [        AX_W-1:0] host_ar,
    input  logic                    host_ar_ready,
    input  logic                    host_r_valid,
    input  logic [         R_W-1:0] host_r,
    output logic                    host_r_ready,
    output logic                    host_aw_valid,
    output logic [        AX_W-1:0] host_aw,
    input  logic                    host_aw_ready,
    output logic                    host_w_valid,
    output logic [         W_W-1:0] host_w,
    input  logic                    host_w_ready,
    input  logic                    host_b_valid,
    input  logic [         B_W-1:0] host_b,
    output logic                    host_b_ready
);

  logic     [N_BANK-1:0][N_GEN-1:0] gen_held_typed;
  err_evt_t [N_BANK-1:0]            wt_err_typed;
  err_evt_t                         err_typed;
  axi_ax_t  [N_BANK-1:0]            bank_ar_typed;
  axi_ax_t  [N_BANK-1:0]            bank_aw_typed;
  axi_w_t   [N_BANK-1:0]            bank_w_typed;
  axi_r_t                           bank_r_typed;
  axi_b_t                           bank_b_typed;
  axi_ax_t                          host_ar_typed;
  axi_ax_t                          host_aw_typed;
  axi_w_t                           host_w_typed;
  axi_r_t                           host_r_typed;
  axi_b_t                           host_b_typed;

  assign gen_held_typed = gen_held;
  assign wt_err_typed   = wt_err;
  assign err            = err_typed;
  assign bank_ar_typed  = bank_ar;
  assign bank_aw_typed  = bank_aw;
  assign bank_w_typed   = bank_w;
  assign bank_r         = bank_r_typed;
  assign bank_b         = bank_b_typed;
  assign host_ar        = host_ar_typed;
  assign host_aw        = host_aw_typed;
  assign host_w         = host_w_typed;
  assign host_r_typed   = host_r;
  assign host_b_typed   = host_b;

  rl_sys u_sys (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_window_base  (window_base),
      .i_window_limit (window_limit),
      .i_window_enable(window_enable),
      .i_window_hold  (window_hold),
      .o_window_idle  (window_idle),
      .o_generation   (generation),
      .o_sweep_active (sweep_active),
      .o_advance_wait (advance_wait),
      .i_sys_acq_req  (sys_acq_req),
      .o_sys_acq_done (sys_acq_done),
      .o_window_base  (bank_window_base),
      .o_window_limit (bank_window_limit),
      .o_window_enable(bank_window_enable),
      .o_window_hold  (bank_window_hold),
      .i_window_busy  (window_busy),
      .o_gen          (gen),
      .o_sweep_start  (sweep_start),
      .o_scrub_urgent (scrub_urgent),
      .i_sweep_active (bank_sweep_active),
      .i_sweep_done   (sweep_done),
      .i_gen_held     (gen_held_typed),
      .i_wt_err_valid (wt_err_valid),
      .i_wt_err       (wt_err_typed),
      .o_err_valid    (err_valid),
      .o_err          (err_typed),
      .i_bank_ar_valid(bank_ar_valid),
      .i_bank_ar      (bank_ar_typed),
      .o_bank_ar_ready(bank_ar_ready),
      .o_bank_r_valid (bank_r_valid),
      .o_bank_r       (bank_r_typed),
      .i_bank_r_ready (bank_r_ready),
      .i_bank_aw_valid(bank_aw_valid),
      .i_bank_aw      (bank_aw_typed),
      .o_bank_aw_ready(bank_aw_ready),
      .i_bank_w_valid (bank_w_valid),
      .i_bank_w       (bank_w_typed),
      .o_bank_w_ready (bank_w_ready),
      .o_bank_b_valid (bank_b_valid),
      .o_bank_b       (bank_b_typed),
      .i_bank_b_ready (bank_b_ready),
      .o_host_ar_valid(host_ar_valid),
      .o_host_ar      (host_ar_typed),
      .i_host_ar_ready(host_ar_ready),
      .i_host_r_valid (host_r_valid),
      .i_host_r       (host_r_typed),
      .o_host_r_ready (host_r_ready),
      .o_host_aw_valid(host_aw_valid),
      .o_host_aw      (host_aw_typed),
      .i_host_aw_ready(host_aw_ready),
      .o_host_w_valid (host_w_valid),
      .o_host_w       (host_w_typed),
      .i_host_w_ready (host_w_ready),
      .i_host_b_valid (host_b_valid),
      .i_host_b       (host_b_typed),
      .o_host_b_ready (host_b_ready)
  );

endmodule
