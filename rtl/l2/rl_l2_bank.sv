// One L2 bank: the tag pipeline with its atomic ALU, the MSHR file and the
// write-through unit of the host window
module rl_l2_bank
  import rl_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic                    o_init_done,
    input  logic                    i_req_valid,
    input  xreq_t                   i_req,
    output logic                    o_req_ready,
    output logic     [    N_CU-1:0] o_rsp_room,
    output logic                    o_rsp_valid,
    output xrsp_t                   o_rsp,
    input  logic     [    N_CU-1:0] i_rsp_credit,
    output logic                    o_atomic_done,
    output logic                    o_ar_valid,
    output axi_ax_t                 o_ar,
    input  logic                    i_ar_ready,
    input  logic                    i_r_valid,
    input  axi_r_t                  i_r,
    output logic                    o_r_ready,
    output logic                    o_aw_valid,
    output axi_ax_t                 o_aw,
    input  logic                    i_aw_ready,
    output logic                    o_w_valid,
    output axi_w_t                  o_w,
    input  logic                    i_w_ready,
    input  logic                    i_b_valid,
    input  axi_b_t                  i_b,
    output logic                    o_b_ready,
    output logic                    o_err_valid,
    output err_evt_t                o_err,
    // Window and generation
    input  logic     [ LADDR_W-1:0] i_window_base,
    input  logic     [ LADDR_W-1:0] i_window_limit,
    input  logic                    i_window_enable,
    input  logic                    i_window_hold,
    output logic                    o_window_busy,
    input  logic     [L2_GEN_W-1:0] i_gen,
    input  logic                    i_sweep_start,
    input  logic                    i_scrub_urgent,
    output logic                    o_sweep_active,
    output logic                    o_sweep_done,
    output logic     [   N_GEN-1:0] o_gen_held,
    // Host port
    output logic                    o_host_ar_valid,
    output axi_ax_t                 o_host_ar,
    input  logic                    i_host_ar_ready,
    input  logic                    i_host_r_valid,
    input  axi_r_t                  i_host_r,
    output logic                    o_host_r_ready,
    output logic                    o_host_aw_valid,
    output axi_ax_t                 o_host_aw,
    input  logic                    i_host_aw_ready,
    output logic                    o_host_w_valid,
    output axi_w_t                  o_host_w,
    input  logic                    i_host_w_ready,
    input  logic                    i_host_b_valid,
    input  axi_b_t                  i_host_b,
    output logic                    o_host_b_ready,
    output logic                    o_wt_err_valid,
    output err_evt_t                o_wt_err
);

  logic        [    LADDR_W-1:0] lookup_laddr;
  logic                          lookup_mshr_hit;
  logic        [  L2_MSHR_W-1:0] lookup_mshr_idx;
  logic        [   N_SECTOR-1:0] lookup_mshr_sectors;
  logic                          lookup_mshr_merge_ok;
  logic                          lookup_wb_hit;
  logic        [    L2_WB_W-1:0] lookup_wb_idx;
  logic        [    L2_WAYS-1:0] lookup_held_ways;
  logic                          mshr_free;
  logic        [  L2_MSHR_W-1:0] mshr_free_idx;
  logic                          wb_free;
  logic        [    L2_WB_W-1:0] wb_free_idx;
  logic                          alloc_valid;
  l2_alloc_t                     alloc;
  logic                          merge_valid;
  logic        [  L2_MSHR_W-1:0] merge_idx;
  logic        [   N_SECTOR-1:0] merge_sectors;
  logic                          wb_data_valid;
  l2_wb_data_t                   wb_data;
  logic                          fill_valid;
  l2_fill_t                      fill;
  logic                          fill_ready;
  logic                          fill_done_valid;
  logic        [  L2_MSHR_W-1:0] fill_done_idx;
  logic                          wb_release_valid;
  logic        [    L2_WB_W-1:0] wb_release_idx;
  logic                          mshr_window_busy;
  logic                          wt_busy;
  logic                          wt_push_valid;
  l2_wt_req_t                    wt_push;
  logic        [L2_WT_CNT_W-1:0] wt_free;
  logic                          wt_lookup_hit;
  logic                          wt_ack_valid;
  l2_wt_ack_t                    wt_ack;
  logic                          wt_ack_take;

  rl_l2_pipe #(
      .BANK(BANK)
  ) u_pipe (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .o_init_done           (o_init_done),
      .i_req_valid           (i_req_valid),
      .i_req                 (i_req),
      .o_req_ready           (o_req_ready),
      .o_rsp_room            (o_rsp_room),
      .o_rsp_valid           (o_rsp_valid),
      .o_rsp                 (o_rsp),
      .i_rsp_credit          (i_rsp_credit),
      .o_atomic_done         (o_atomic_done),
      .o_lookup_laddr        (lookup_laddr),
      .i_lookup_mshr_hit     (lookup_mshr_hit),
      .i_lookup_mshr_idx     (lookup_mshr_idx),
      .i_lookup_mshr_sectors (lookup_mshr_sectors),
      .i_lookup_mshr_merge_ok(lookup_mshr_merge_ok),
      .i_lookup_wb_hit       (lookup_wb_hit),
      .i_lookup_wb_idx       (lookup_wb_idx),
      .i_lookup_held_ways    (lookup_held_ways),
      .i_mshr_free           (mshr_free),
      .i_mshr_free_idx       (mshr_free_idx),
      .i_wb_free             (wb_free),
      .i_wb_free_idx         (wb_free_idx),
      .o_alloc_valid         (alloc_valid),
      .o_alloc               (alloc),
      .o_merge_valid         (merge_valid),
      .o_merge_idx           (merge_idx),
      .o_merge_sectors       (merge_sectors),
      .o_wb_data_valid       (wb_data_valid),
      .o_wb_data             (wb_data),
      .i_fill_valid          (fill_valid),
      .i_fill                (fill),
      .o_fill_ready          (fill_ready),
      .o_fill_done_valid     (fill_done_valid),
      .o_fill_done_idx       (fill_done_idx),
      .i_wb_release_valid    (wb_release_valid),
      .i_wb_release_idx      (wb_release_idx),
      .i_window_base         (i_window_base),
      .i_window_limit        (i_window_limit),
      .i_window_enable       (i_window_enable),
      .i_window_hold         (i_window_hold),
      .i_mshr_window_busy    (mshr_window_busy),
      .i_wt_busy             (wt_busy),
      .o_window_busy         (o_window_busy),
      .i_gen                 (i_gen),
      .i_sweep_start         (i_sweep_start),
      .i_scrub_urgent        (i_scrub_urgent),
      .o_sweep_active        (o_sweep_active),
      .o_sweep_done          (o_sweep_done),
      .o_wt_push_valid       (wt_push_valid),
      .o_wt_push             (wt_push),
      .i_wt_free             (wt_free),
      .i_wt_lookup_hit       (wt_lookup_hit),
      .i_wt_ack_valid        (wt_ack_valid),
      .i_wt_ack              (wt_ack),
      .o_wt_ack_take         (wt_ack_take)
  );

  rl_l2_mshr #(
      .BANK(BANK)
  ) u_mshr (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_lookup_laddr        (lookup_laddr),
      .o_lookup_mshr_hit     (lookup_mshr_hit),
      .o_lookup_mshr_idx     (lookup_mshr_idx),
      .o_lookup_mshr_sectors (lookup_mshr_sectors),
      .o_lookup_mshr_merge_ok(lookup_mshr_merge_ok),
      .o_lookup_wb_hit       (lookup_wb_hit),
      .o_lookup_wb_idx       (lookup_wb_idx),
      .o_lookup_held_ways    (lookup_held_ways),
      .o_mshr_free           (mshr_free),
      .o_mshr_free_idx       (mshr_free_idx),
      .o_wb_free             (wb_free),
      .o_wb_free_idx         (wb_free_idx),
      .i_alloc_valid         (alloc_valid),
      .i_alloc               (alloc),
      .i_merge_valid         (merge_valid),
      .i_merge_idx           (merge_idx),
      .i_merge_sectors       (merge_sectors),
      .i_wb_data_valid       (wb_data_valid),
      .i_wb_data             (wb_data),
      .o_fill_valid          (fill_valid),
      .o_fill                (fill),
      .i_fill_ready          (fill_ready),
      .i_fill_done_valid     (fill_done_valid),
      .i_fill_done_idx       (fill_done_idx),
      .o_wb_release_valid    (wb_release_valid),
      .o_wb_release_idx      (wb_release_idx),
      .o_ar_valid            (o_ar_valid),
      .o_ar                  (o_ar),
      .i_ar_ready            (i_ar_ready),
      .i_r_valid             (i_r_valid),
      .i_r                   (i_r),
      .o_r_ready             (o_r_ready),
      .o_aw_valid            (o_aw_valid),
      .o_aw                  (o_aw),
      .i_aw_ready            (i_aw_ready),
      .o_w_valid             (o_w_valid),
      .o_w                   (o_w),
      .i_w_ready             (i_w_ready),
      .i_b_valid             (i_b_valid),
      .i_b                   (i_b),
      .o_b_ready             (o_b_ready),
      .o_err_valid           (o_err_valid),
      .o_err                 (o_err),
      .o_host_ar_valid       (o_host_ar_valid),
      .o_host_ar             (o_host_ar),
      .i_host_ar_ready       (i_host_ar_ready),
      .i_host_r_valid        (i_host_r_valid),
      .i_host_r              (i_host_r),
      .o_host_r_ready        (o_host_r_ready),
      .o_gen_held            (o_gen_held),
      .o_window_busy         (mshr_window_busy)
  );

  rl_l2_wt #(
      .BANK(BANK)
  ) u_wt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_valid  (wt_push_valid),
      .i_push        (wt_push),
      .o_free        (wt_free),
      .i_lookup_laddr(lookup_laddr),
      .o_lookup_hit  (wt_lookup_hit),
      .o_ack_valid   (wt_ack_valid),
      .o_ack         (wt_ack),
      .i_ack_take    (wt_ack_take),
      .o_busy        (wt_busy),
      .o_aw_valid    (o_host_aw_valid),
      .o_aw          (o_host_aw),
      .i_aw_ready    (i_host_aw_ready),
      .o_w_valid     (o_host_w_valid),
      .o_w           (o_host_w),
      .i_w_ready     (i_host_w_ready),
      .i_b_valid     (i_host_b_valid),
      .i_b           (i_host_b),
      .o_b_ready     (o_host_b_ready),
      .o_err_valid   (o_wt_err_valid),
      .o_err         (o_wt_err)
  );

`ifndef SYNTHESIS
  a_fill_done_after_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_ready |-> fill_valid)
  else $error("rl_l2_bank: fill accepted while none is offered");
`endif

endmodule
