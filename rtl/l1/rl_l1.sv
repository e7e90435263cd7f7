// L1 tile of one compute unit. Requests are checked at the CU port, pass the
// scope engine, which holds releases and answers fences, and then run through
// the L1 pipeline. The engine watches the pipeline, the bank grants and the
// responses leaving on the CU port.
module rl_l1
  import rl_pkg::*;
#(
    // Only the assertions read the tile index
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned CU = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned RELEASE_WAIT_W = 16
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_init_done,
    input  logic                          i_cu_req_valid,
    output logic                          o_cu_req_ready,
    input  cu_req_t                       i_cu_req,
    output logic                          o_cu_rsp_valid,
    output cu_rsp_t                       o_cu_rsp,
    output logic                          o_xreq_valid,
    output logic     [        BANK_W-1:0] o_xreq_bank,
    output xreq_t                         o_xreq,
    input  logic     [        N_BANK-1:0] i_xreq_ready,
    input  logic     [        N_BANK-1:0] i_xreq_grant,
    input  logic                          i_xrsp_valid,
    output logic                          o_xrsp_ready,
    input  xrsp_t                         i_xrsp,
    output logic                          o_sys_acq_req,
    input  logic                          i_sys_acq_done,
    output logic                          o_release_valid,
    output logic     [RELEASE_WAIT_W-1:0] o_release_wait,
    output logic                          o_err_valid,
    output err_evt_t                      o_err
);

  // Checker to scope engine
  logic                    check_valid;
  logic                    check_ready;
  cu_req_t                 check_req;
  logic                    err_rsp_valid;
  logic                    err_rsp_ready;
  cu_rsp_t                 err_rsp;

  // Scope engine to pipeline
  logic                    req_valid;
  logic                    req_ready;
  cu_req_t                 req;
  logic                    req_epoch;
  logic                    slot_valid;
  cu_rsp_t                 slot_rsp;
  logic                    slot_ready;
  logic                    flash_inval;
  logic                    clear_valid;
  logic                    clear_take;
  logic    [  LADDR_W-1:0] clear_laddr;
  logic    [ N_SECTOR-1:0] clear_sectors;

  // Pipeline view
  logic                    cu_rsp_ack;
  logic                    cu_rsp_epoch;
  logic                    p1_busy;
  logic    [   WARP_W-1:0] p1_warp;
  logic                    wait_busy;
  logic    [   WARP_W-1:0] wait_warp;
  logic                    push;
  logic    [   BANK_W-1:0] push_bank;
  logic                    load_queued;
  logic                    load_merged;
  logic    [   WARP_W-1:0] load_warp;
  logic                    alloc;
  logic    [L1_MSHR_W-1:0] alloc_idx;
  logic    [L1_MSHR_W-1:0] merge_idx;
  logic                    beat_valid;
  logic    [   WARP_W-1:0] beat_warp;
  logic    [    TAG_W-1:0] beat_tag;
  logic                    beat_last;
  logic                    beat_take;
  logic                    beat_hold;

  rl_l1_check u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (i_init_done),
      .i_cu_req_valid (i_cu_req_valid),
      .o_cu_req_ready (o_cu_req_ready),
      .i_cu_req       (i_cu_req),
      .o_req_valid    (check_valid),
      .i_req_ready    (check_ready),
      .o_req          (check_req),
      .o_err_rsp_valid(err_rsp_valid),
      .i_err_rsp_ready(err_rsp_ready),
      .o_err_rsp      (err_rsp),
      .o_err_valid    (o_err_valid),
      .o_err          (o_err)
  );

  rl_scope #(
      .RELEASE_WAIT_W(RELEASE_WAIT_W)
  ) u_scope (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req_valid    (check_valid),
      .o_req_ready    (check_ready),
      .i_req          (check_req),
      .o_req_valid    (req_valid),
      .i_req_ready    (req_ready),
      .o_req          (req),
      .o_req_epoch    (req_epoch),
      .i_p1_busy      (p1_busy),
      .i_p1_warp      (p1_warp),
      .i_wait_busy    (wait_busy),
      .i_wait_warp    (wait_warp),
      .i_push         (push),
      .i_push_bank    (push_bank),
      .i_load_queued  (load_queued),
      .i_load_merged  (load_merged),
      .i_load_warp    (load_warp),
      .i_alloc        (alloc),
      .i_alloc_idx    (alloc_idx),
      .i_merge_idx    (merge_idx),
      .i_xreq_grant   (i_xreq_grant),
      .i_beat_valid   (beat_valid),
      .i_beat_warp    (beat_warp),
      .i_beat_tag     (beat_tag),
      .i_beat_last    (beat_last),
      .i_beat_take    (beat_take),
      .o_beat_hold    (beat_hold),
      .i_cu_rsp_valid (o_cu_rsp_valid),
      .i_cu_rsp_warp  (o_cu_rsp.warp),
      .i_cu_rsp_ack   (cu_rsp_ack),
      .i_cu_rsp_epoch (cu_rsp_epoch),
      .i_err_rsp_valid(err_rsp_valid),
      .o_err_rsp_ready(err_rsp_ready),
      .i_err_rsp      (err_rsp),
      .o_slot_valid   (slot_valid),
      .o_slot_rsp     (slot_rsp),
      .i_slot_ready   (slot_ready),
      .o_flash        (flash_inval),
      .o_clear_valid  (clear_valid),
      .i_clear_take   (clear_take),
      .o_clear_laddr  (clear_laddr),
      .o_clear_sectors(clear_sectors),
      .o_sys_acq_req  (o_sys_acq_req),
      .i_sys_acq_done (i_sys_acq_done),
      .o_release_valid(o_release_valid),
      .o_release_wait (o_release_wait)
  );

  rl_l1_core u_core (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req           (req),
      .i_req_epoch     (req_epoch),
      .i_flash_inval   (flash_inval),
      .i_clear_valid   (clear_valid),
      .o_clear_take    (clear_take),
      .i_clear_laddr   (clear_laddr),
      .i_clear_sectors (clear_sectors),
      .i_slot_rsp_valid(slot_valid),
      .i_slot_rsp      (slot_rsp),
      .o_slot_rsp_ready(slot_ready),
      .o_cu_rsp_valid  (o_cu_rsp_valid),
      .o_cu_rsp        (o_cu_rsp),
      .o_cu_rsp_ack    (cu_rsp_ack),
      .o_cu_rsp_epoch  (cu_rsp_epoch),
      .o_p1_busy       (p1_busy),
      .o_p1_warp       (p1_warp),
      .o_wait_busy     (wait_busy),
      .o_wait_warp     (wait_warp),
      .o_push          (push),
      .o_push_bank     (push_bank),
      .o_load_queued   (load_queued),
      .o_load_merged   (load_merged),
      .o_load_warp     (load_warp),
      .o_alloc         (alloc),
      .o_alloc_idx     (alloc_idx),
      .o_merge_idx     (merge_idx),
      .o_beat_valid    (beat_valid),
      .o_beat_warp     (beat_warp),
      .o_beat_tag      (beat_tag),
      .o_beat_last     (beat_last),
      .o_beat_take     (beat_take),
      .i_beat_hold     (beat_hold),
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
