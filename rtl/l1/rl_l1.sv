// L1 tile of one compute unit. Requests are checked at the CU port and then
// run through the L1 pipeline. rl_scope will later sit between the two,
// drive the fixed-priority response slot, the flash invalidate and the
// request epoch, and watch the responses leaving on the CU port.
module rl_l1
  import rl_pkg::*;
#(
    // Only the assertions read the tile index
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned CU = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_init_done,
    input  logic                  i_cu_req_valid,
    output logic                  o_cu_req_ready,
    input  cu_req_t               i_cu_req,
    output logic                  o_cu_rsp_valid,
    output cu_rsp_t               o_cu_rsp,
    output logic                  o_xreq_valid,
    output logic     [BANK_W-1:0] o_xreq_bank,
    output xreq_t                 o_xreq,
    input  logic     [N_BANK-1:0] i_xreq_ready,
    // Bank grants order loads for the scope engine, which is not present yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [N_BANK-1:0] i_xreq_grant,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  i_xrsp_valid,
    output logic                  o_xrsp_ready,
    input  xrsp_t                 i_xrsp,
    output logic                  o_err_valid,
    output err_evt_t              o_err
);

  logic    req_valid;
  logic    req_ready;
  cu_req_t req;
  logic    slot_valid;
  cu_rsp_t slot_rsp;
  logic    flash_inval;
  logic    req_epoch;

  rl_l1_check #(
      .SCOPE_ENGINE(1'b0)
  ) u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (i_init_done),
      .i_cu_req_valid (i_cu_req_valid),
      .o_cu_req_ready (o_cu_req_ready),
      .i_cu_req       (i_cu_req),
      .o_req_valid    (req_valid),
      .i_req_ready    (req_ready),
      .o_req          (req),
      .o_err_rsp_valid(slot_valid),
      .i_err_rsp_ready(1'b1),
      .o_err_rsp      (slot_rsp),
      .o_err_valid    (o_err_valid),
      .o_err          (o_err)
  );

  // Scope engine insertion point
  assign flash_inval = 1'b0;
  assign req_epoch   = 1'b0;

  rl_l1_core u_core (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req           (req),
      .i_req_epoch     (req_epoch),
      .i_flash_inval   (flash_inval),
      .i_slot_rsp_valid(slot_valid),
      .i_slot_rsp      (slot_rsp),
      .o_cu_rsp_valid  (o_cu_rsp_valid),
      .o_cu_rsp        (o_cu_rsp),
      .o_xreq_valid    (o_xreq_valid),
      .o_xreq_bank     (o_xreq_bank),
      .o_xreq          (o_xreq),
      .i_xreq_ready    (i_xreq_ready),
      .i_xrsp_valid    (i_xrsp_valid),
      .o_xrsp_ready    (o_xrsp_ready),
      .i_xrsp          (i_xrsp)
  );

`ifndef SYNTHESIS
  a_cu_index :
  assert property (@(posedge i_clk) CU < N_CU)
  else $error("rl_l1: CU index out of range");

  a_response_own_tile :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_xrsp_valid |-> i_xrsp.dst == CU_W'(CU))
  else $error("rl_l1: crossbar response for another tile");
`endif

endmodule
