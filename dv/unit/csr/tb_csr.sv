// rl_csr with flat ports, and the APB port under the names cocotbext-apb expects
module tb_csr
  import rl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // Error events
    input  logic [   N_CU-1:0]              tile_err_valid,
    input  logic [   N_CU-1:0][        2:0] tile_err_cause,
    input  logic [   N_CU-1:0][PADDR_W-1:0] tile_err_addr,
    input  logic [ N_BANK-1:0]              bank_err_valid,
    input  logic [ N_BANK-1:0][        2:0] bank_err_cause,
    input  logic [ N_BANK-1:0][PADDR_W-1:0] bank_err_addr,
    input  logic                            sys_err_valid,
    input  logic [        2:0]              sys_err_cause,
    input  logic [PADDR_W-1:0]              sys_err_addr,
    output logic                            irq,

    // Window and system status
    output logic [ LADDR_W-1:0] window_base,
    output logic [ LADDR_W-1:0] window_limit,
    output logic                window_enable,
    output logic                window_hold,
    input  logic                window_idle,
    input  logic [L2_GEN_W-1:0] generation,
    input  logic [  N_BANK-1:0] sweep_active,
    input  logic                advance_wait,

    // Counted events
    input logic [  N_CU-1:0]       cu_rsp_valid,
    input logic [N_DRAM-1:0]       dram_r_beat,
    input logic [N_DRAM-1:0]       dram_w_beat,
    input logic [N_BANK-1:0]       atomic_done,
    input logic [  N_CU-1:0]       release_valid,
    input logic [  N_CU-1:0][15:0] release_wait,

    // Pauses the assertions while a test preloads a counter
    input logic assert_off
);

  err_evt_t [  N_CU-1:0] tile_err;
  err_evt_t [N_BANK-1:0] bank_err;
  err_evt_t              sys_err;

  for (genvar cu = 0; cu < N_CU; cu++) begin : g_tile
    assign tile_err[cu].cause = tile_err_cause[cu];
    assign tile_err[cu].addr  = tile_err_addr[cu];
  end

  for (genvar bank = 0; bank < N_BANK; bank++) begin : g_bank
    assign bank_err[bank].cause = bank_err_cause[bank];
    assign bank_err[bank].addr  = bank_err_addr[bank];
  end

  assign sys_err.cause = sys_err_cause;
  assign sys_err.addr  = sys_err_addr;

  rl_csr #(
      .RELEASE_WAIT_W(16)
  ) u_csr (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_apb_psel      (apb_psel),
      .i_apb_penable   (apb_penable),
      .i_apb_pwrite    (apb_pwrite),
      .i_apb_paddr     (apb_paddr),
      .i_apb_pwdata    (apb_pwdata),
      .i_apb_pstrb     (apb_pstrb),
      .o_apb_prdata    (apb_prdata),
      .o_apb_pready    (apb_pready),
      .o_apb_pslverr   (apb_pslverr),
      .i_tile_err_valid(tile_err_valid),
      .i_tile_err      (tile_err),
      .i_bank_err_valid(bank_err_valid),
      .i_bank_err      (bank_err),
      .i_sys_err_valid (sys_err_valid),
      .i_sys_err       (sys_err),
      .o_irq           (irq),
      .o_window_base   (window_base),
      .o_window_limit  (window_limit),
      .o_window_enable (window_enable),
      .o_window_hold   (window_hold),
      .i_window_idle   (window_idle),
      .i_generation    (generation),
      .i_sweep_active  (sweep_active),
      .i_advance_wait  (advance_wait),
      .i_cu_rsp_valid  (cu_rsp_valid),
      .i_dram_r_beat   (dram_r_beat),
      .i_dram_w_beat   (dram_w_beat),
      .i_atomic_done   (atomic_done),
      .i_release_valid (release_valid),
      .i_release_wait  (release_wait)
  );

  always @(assert_off) begin
    if (assert_off) begin
      $assertoff;
    end else begin
      $asserton;
    end
  end

  // PPROT is ignored by the block
  logic unused_pprot;
  assign unused_pprot = ^apb_pprot;

endmodule
