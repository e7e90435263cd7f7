// Equivalence view of rl_scope: every output as it is, except the release wait,
// which is seen only with its valid, the way the register block takes it.
module rl_scope_report_view
  import rl_pkg::*;
#(
    parameter int unsigned RELEASE_WAIT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic    i_req_valid,
    output logic    o_req_ready,
    input  cu_req_t i_req,

    output logic    o_req_valid,
    input  logic    i_req_ready,
    output cu_req_t o_req,
    output logic    o_req_epoch,

    input logic              i_p1_busy,
    input logic [WARP_W-1:0] i_p1_warp,
    input logic              i_wait_busy,
    input logic [WARP_W-1:0] i_wait_warp,

    input logic                 i_push,
    input logic [   BANK_W-1:0] i_push_bank,
    input logic                 i_load_queued,
    input logic                 i_load_merged,
    input logic [   WARP_W-1:0] i_load_warp,
    input logic                 i_alloc,
    input logic [L1_MSHR_W-1:0] i_alloc_idx,
    input logic [L1_MSHR_W-1:0] i_merge_idx,
    input logic [   N_BANK-1:0] i_xreq_grant,

    input  logic              i_beat_valid,
    input  logic [WARP_W-1:0] i_beat_warp,
    input  logic [ TAG_W-1:0] i_beat_tag,
    input  logic              i_beat_last,
    input  logic              i_beat_take,
    output logic              o_beat_hold,

    input logic              i_cu_rsp_valid,
    input logic [WARP_W-1:0] i_cu_rsp_warp,
    input logic              i_cu_rsp_ack,
    input logic              i_cu_rsp_epoch,

    input  logic    i_err_rsp_valid,
    output logic    o_err_rsp_ready,
    input  cu_rsp_t i_err_rsp,
    output logic    o_slot_valid,
    output cu_rsp_t o_slot_rsp,
    input  logic    i_slot_ready,

    output logic o_flash,

    output logic                o_clear_valid,
    input  logic                i_clear_take,
    output logic [ LADDR_W-1:0] o_clear_laddr,
    output logic [N_SECTOR-1:0] o_clear_sectors,

    output logic o_sys_acq_req,
    input  logic i_sys_acq_done,

    output logic                      o_report_valid,
    output logic [RELEASE_WAIT_W-1:0] o_report_wait
);

  logic                      release_valid;
  logic [RELEASE_WAIT_W-1:0] release_wait;

  rl_scope #(
      .RELEASE_WAIT_W(RELEASE_WAIT_W)
  ) u_scope (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req_valid    (i_req_valid),
      .o_req_ready    (o_req_ready),
      .i_req          (i_req),
      .o_req_valid    (o_req_valid),
      .i_req_ready    (i_req_ready),
      .o_req          (o_req),
      .o_req_epoch    (o_req_epoch),
      .i_p1_busy      (i_p1_busy),
      .i_p1_warp      (i_p1_warp),
      .i_wait_busy    (i_wait_busy),
      .i_wait_warp    (i_wait_warp),
      .i_push         (i_push),
      .i_push_bank    (i_push_bank),
      .i_load_queued  (i_load_queued),
      .i_load_merged  (i_load_merged),
      .i_load_warp    (i_load_warp),
      .i_alloc        (i_alloc),
      .i_alloc_idx    (i_alloc_idx),
      .i_merge_idx    (i_merge_idx),
      .i_xreq_grant   (i_xreq_grant),
      .i_beat_valid   (i_beat_valid),
      .i_beat_warp    (i_beat_warp),
      .i_beat_tag     (i_beat_tag),
      .i_beat_last    (i_beat_last),
      .i_beat_take    (i_beat_take),
      .o_beat_hold    (o_beat_hold),
      .i_cu_rsp_valid (i_cu_rsp_valid),
      .i_cu_rsp_warp  (i_cu_rsp_warp),
      .i_cu_rsp_ack   (i_cu_rsp_ack),
      .i_cu_rsp_epoch (i_cu_rsp_epoch),
      .i_err_rsp_valid(i_err_rsp_valid),
      .o_err_rsp_ready(o_err_rsp_ready),
      .i_err_rsp      (i_err_rsp),
      .o_slot_valid   (o_slot_valid),
      .o_slot_rsp     (o_slot_rsp),
      .i_slot_ready   (i_slot_ready),
      .o_flash        (o_flash),
      .o_clear_valid  (o_clear_valid),
      .i_clear_take   (i_clear_take),
      .o_clear_laddr  (o_clear_laddr),
      .o_clear_sectors(o_clear_sectors),
      .o_sys_acq_req  (o_sys_acq_req),
      .i_sys_acq_done (i_sys_acq_done),
      .o_release_valid(release_valid),
      .o_release_wait (release_wait)
  );

  assign o_report_valid = release_valid;
  assign o_report_wait  = release_valid ? release_wait : '0;

endmodule
