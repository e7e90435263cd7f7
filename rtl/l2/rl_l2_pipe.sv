// Tag pipeline of one L2 bank. The front (rl_l2_pipe_front) runs P0 and P1,
// the decision (rl_l2_pipe_decide) runs P2, and P3 to P5 live in
// rl_l2_pipe_data. The stage registers, the tag array, the LRU bits and the
// window kind and generation of every MSHR sit in rl_l2_pipe_stage, which
// writes tag state at P4, once a store's byte-valid row is known. This module
// only connects them.
module rl_l2_pipe
  import rl_pkg::*;
  import rl_l2_pipe_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    output logic                          o_init_done,
    // Crossbar
    input  logic                          i_req_valid,
    input  xreq_t                         i_req,
    output logic                          o_req_ready,
    output logic        [       N_CU-1:0] o_rsp_room,
    output logic                          o_rsp_valid,
    output xrsp_t                         o_rsp,
    input  logic        [       N_CU-1:0] i_rsp_credit,
    output logic                          o_atomic_done,
    // MSHR file
    output logic        [    LADDR_W-1:0] o_lookup_laddr,
    input  logic                          i_lookup_mshr_hit,
    input  logic        [  L2_MSHR_W-1:0] i_lookup_mshr_idx,
    input  logic        [   N_SECTOR-1:0] i_lookup_mshr_sectors,
    input  logic                          i_lookup_mshr_merge_ok,
    input  logic                          i_lookup_wb_hit,
    input  logic        [    L2_WB_W-1:0] i_lookup_wb_idx,
    input  logic        [    L2_WAYS-1:0] i_lookup_held_ways,
    input  logic                          i_mshr_free,
    input  logic        [  L2_MSHR_W-1:0] i_mshr_free_idx,
    input  logic                          i_wb_free,
    input  logic        [    L2_WB_W-1:0] i_wb_free_idx,
    output logic                          o_alloc_valid,
    output l2_alloc_t                     o_alloc,
    output logic                          o_merge_valid,
    output logic        [  L2_MSHR_W-1:0] o_merge_idx,
    output logic        [   N_SECTOR-1:0] o_merge_sectors,
    output logic                          o_wb_data_valid,
    output l2_wb_data_t                   o_wb_data,
    input  logic                          i_fill_valid,
    input  l2_fill_t                      i_fill,
    output logic                          o_fill_ready,
    output logic                          o_fill_done_valid,
    output logic        [  L2_MSHR_W-1:0] o_fill_done_idx,
    input  logic                          i_wb_release_valid,
    input  logic        [    L2_WB_W-1:0] i_wb_release_idx,
    // Window, generation and sweeps
    input  logic        [    LADDR_W-1:0] i_window_base,
    input  logic        [    LADDR_W-1:0] i_window_limit,
    input  logic                          i_window_enable,
    input  logic                          i_window_hold,
    // Window passes held by the MSHR file and the write-through unit, and
    // the bank's total
    input  logic                          i_mshr_window_busy,
    input  logic                          i_wt_busy,
    output logic                          o_window_busy,
    input  logic        [   L2_GEN_W-1:0] i_gen,
    input  logic                          i_sweep_start,
    input  logic                          i_scrub_urgent,
    output logic                          o_sweep_active,
    output logic                          o_sweep_done,
    // Write-through unit
    output logic                          o_wt_push_valid,
    output l2_wt_req_t                    o_wt_push,
    input  logic        [L2_WT_CNT_W-1:0] i_wt_free,
    input  logic                          i_wt_lookup_hit,
    input  logic                          i_wt_ack_valid,
    input  l2_wt_ack_t                    i_wt_ack,
    output logic                          o_wt_ack_take
);

  // Credits toward each tile's response queue
  logic       [        N_CU-1:0] credit_one;
  logic       [        N_CU-1:0] credit_two;

  // Input and replay queue
  logic                          in_valid;
  l2_desc_t                      in_desc;
  logic                          in_take;
  logic       [    RQ_CNT_W-1:0] rq_free;
  logic                          rq_cam_hit;
  logic                          rq_pick_valid;
  logic       [    RQ_IDX_W-1:0] rq_pick_idx;
  l2_desc_t                      rq_pick_desc;
  logic                          rq_pick_err;
  logic                          rq_pick_follow;
  logic                          rq_pick_slot_ok;
  logic                          rq_take;
  logic                          rq_p1_valid;
  logic                          rq_upd_valid;
  logic                          rq_upd_new;
  logic                          rq_upd_done;
  logic       [L2_PAYLOAD_W-1:0] pl_rd_idx;
  logic       [      LINE_W-1:0] pl_rd_data;
  logic       [  LINE_BYTES-1:0] pl_rd_mask;
  logic       [L2_PAYLOAD_W-1:0] pl_op_idx;
  logic       [      LINE_W-1:0] pl_op_data;
  logic                          pl_free_valid;

  // P0
  logic       [    N_SECTOR-1:0] busy_cols;
  logic                          busy_bv;
  logic                          busy_rsp;
  l2_issue_t                     issue;

  // P1
  l2_issue_t                     p1;
  logic       [   TAG_ROW_W-1:0] tag_rdata;
  l2_way_t                       p1_ways         [L2_WAYS];
  logic       [     L2_WAYS-1:0] p1_tag_match;
  logic       [     N_OLDER-1:0] p1_same_set;
  logic       [     N_OLDER-1:0] p1_same_line;
  logic                          p1_window;

  // P2
  l2_issue_t                     p2;
  l2_way_t                       p2_ways         [L2_WAYS];
  logic       [     L2_WAYS-1:0] p2_tag_match;
  logic       [      PLRU_W-1:0] p2_lru;
  logic                          p2_cam_hit;
  logic       [     N_OLDER-1:0] p2_same_set;
  logic       [     N_OLDER-1:0] p2_same_line;
  logic                          p2_window;
  logic                          mshr_installed;
  logic                          mshr_window;
  logic       [    L2_GEN_W-1:0] mshr_gen;
  logic                          mshr_release;
  l2_pass_t                      decide;

  // P3 to P6
  l2_pass_t                      p3;
  l2_pass_t                      p4;
  l2_pass_t                      p5;
  l2_way_t                       p4_state;
  l2_way_t                       p5_state;
  l2_tag_wr_t                    p6;
  logic                          fill_installed;

  // Stage registers, tag array, LRU bits and MSHR tables
  rl_l2_pipe_stage u_stage (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .o_init_done         (o_init_done),
      .i_issue             (issue),
      .o_tag_row           (tag_rdata),
      .i_p1_ways           (p1_ways),
      .i_p1_tag_match      (p1_tag_match),
      .i_p1_same_set       (p1_same_set),
      .i_p1_same_line      (p1_same_line),
      .i_p1_window         (p1_window),
      .i_p1_cam_hit        (rq_cam_hit),
      .o_p1                (p1),
      .o_p2                (p2),
      .o_p2_ways           (p2_ways),
      .o_p2_tag_match      (p2_tag_match),
      .o_p2_lru            (p2_lru),
      .o_p2_cam_hit        (p2_cam_hit),
      .o_p2_same_set       (p2_same_set),
      .o_p2_same_line      (p2_same_line),
      .o_p2_window         (p2_window),
      .i_decide            (decide),
      .o_p3                (p3),
      .o_p4                (p4),
      .o_p5                (p5),
      .i_p4_state          (p4_state),
      .o_p5_state          (p5_state),
      .o_p6                (p6),
      .o_rq_p1_valid       (rq_p1_valid),
      .o_rq_upd_valid      (rq_upd_valid),
      .o_rq_upd_new        (rq_upd_new),
      .o_rq_upd_done       (rq_upd_done),
      .o_fill_installed    (fill_installed),
      .o_pl_free_valid     (pl_free_valid),
      .o_lookup_laddr      (o_lookup_laddr),
      .i_lookup_mshr_hit   (i_lookup_mshr_hit),
      .i_lookup_mshr_idx   (i_lookup_mshr_idx),
      .o_mshr_installed    (mshr_installed),
      .o_lookup_mshr_window(mshr_window),
      .o_lookup_mshr_gen   (mshr_gen),
      .i_mshr_free_idx     (i_mshr_free_idx),
      .i_alloc_valid       (o_alloc_valid),
      .i_alloc_sectors     (o_alloc.sectors),
      .i_alloc_window      (o_alloc.window),
      .i_alloc_gen         (o_alloc.gen),
      .i_mshr_release      (mshr_release),
      .i_fill_valid        (i_fill_valid),
      .o_fill_ready        (o_fill_ready),
      .o_fill_done_valid   (o_fill_done_valid),
      .o_fill_done_idx     (o_fill_done_idx),
      .i_mshr_window_busy  (i_mshr_window_busy),
      .i_wt_busy           (i_wt_busy),
      .o_window_busy       (o_window_busy),
      .o_atomic_done       (o_atomic_done)
  );

  // Bank input and payload buffer
  rl_l2_pipe_input u_input (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (o_init_done),
      .i_queue_free(rq_free),
      .i_req_valid (i_req_valid),
      .i_req       (i_req),
      .o_req_ready (o_req_ready),
      .o_cand_valid(in_valid),
      .o_cand      (in_desc),
      .i_take      (in_take),
      .i_rd_idx    (pl_rd_idx),
      .o_rd_data   (pl_rd_data),
      .o_rd_mask   (pl_rd_mask),
      .i_op_idx    (pl_op_idx),
      .o_op_data   (pl_op_data),
      .i_free_valid(pl_free_valid),
      .i_free_idx  (p4.desc.pidx)
  );

  // Replay queue
  rl_l2_pipe_replay u_replay (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cam_laddr       (p1.desc.hdr.laddr),
      .o_cam_hit         (rq_cam_hit),
      .i_credit_one      (credit_one),
      .i_credit_two      (credit_two),
      .i_busy_cols       (busy_cols),
      .i_busy_bv         (busy_bv),
      .i_busy_rsp        (busy_rsp),
      .o_pick_valid      (rq_pick_valid),
      .o_pick_idx        (rq_pick_idx),
      .o_pick_desc       (rq_pick_desc),
      .o_pick_err        (rq_pick_err),
      .o_pick_follow     (rq_pick_follow),
      .o_pick_slot_ok    (rq_pick_slot_ok),
      .i_pick_take       (rq_take),
      .i_p1_valid        (rq_p1_valid),
      .i_p1_idx          (p1.qidx),
      .i_p1_desc         (p1.desc),
      .i_upd_valid       (rq_upd_valid),
      .i_upd_new         (rq_upd_new),
      .i_upd_idx         (p3.qidx),
      .i_upd_done        (rq_upd_done),
      .i_upd_wait        (p3.wait_kind),
      .i_upd_wait_idx    (p3.wait_idx),
      .i_upd_desc        (p3.desc),
      .i_install_valid   (fill_installed),
      .i_install_idx     (p5.mshr),
      .i_install_err     (p5.fill_err),
      .i_release_valid   (o_fill_done_valid),
      .i_wb_release_valid(i_wb_release_valid),
      .i_wb_release_idx  (i_wb_release_idx),
      .i_window_hold     (i_window_hold),
      .o_free_count      (rq_free)
  );

  // P0 and P1
  rl_l2_pipe_front u_front (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (o_init_done),
      .i_rsp_credit    (i_rsp_credit),
      .o_rsp_room      (o_rsp_room),
      .o_credit_one    (credit_one),
      .o_credit_two    (credit_two),
      .i_fill_valid    (i_fill_valid),
      .i_fill          (i_fill),
      .i_replay_valid  (rq_pick_valid),
      .i_replay_idx    (rq_pick_idx),
      .i_replay_desc   (rq_pick_desc),
      .i_replay_err    (rq_pick_err),
      .i_replay_follow (rq_pick_follow),
      .i_replay_slot_ok(rq_pick_slot_ok),
      .o_replay_take   (rq_take),
      .i_input_valid   (in_valid),
      .i_input_desc    (in_desc),
      .o_input_take    (in_take),
      .o_busy_cols     (busy_cols),
      .o_busy_bv       (busy_bv),
      .o_busy_rsp      (busy_rsp),
      .o_issue         (issue),
      .i_p1            (p1),
      .i_p2            (p2),
      .i_p3            (p3),
      .i_p4            (p4),
      .i_p5            (p5),
      .i_tag_row       (tag_rdata),
      .o_p1_ways       (p1_ways),
      .o_p1_tag_match  (p1_tag_match),
      .o_p1_same_set   (p1_same_set),
      .o_p1_same_line  (p1_same_line),
      .i_ack_valid     (i_wt_ack_valid),
      .i_ack_dst       (i_wt_ack.rsp.dst),
      .i_sweep_start   (i_sweep_start),
      .i_scrub_urgent  (i_scrub_urgent),
      .o_sweep_active  (o_sweep_active),
      .o_sweep_done    (o_sweep_done),
      .i_window_base   (i_window_base),
      .i_window_limit  (i_window_limit),
      .i_window_enable (i_window_enable),
      .o_p1_window     (p1_window)
  );

  // P2
  rl_l2_pipe_decide #(
      .BANK(BANK)
  ) u_decide (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_p2                  (p2),
      .i_p2_ways             (p2_ways),
      .i_p2_tag_match        (p2_tag_match),
      .i_p2_lru              (p2_lru),
      .i_p2_cam_hit          (p2_cam_hit),
      .i_p2_same_set         (p2_same_set),
      .i_p2_same_line        (p2_same_line),
      .i_p3                  (p3),
      .i_p4                  (p4),
      .i_p5                  (p5),
      .i_p5_state            (p5_state),
      .i_p6                  (p6),
      .i_lookup_mshr_hit     (i_lookup_mshr_hit),
      .i_lookup_mshr_idx     (i_lookup_mshr_idx),
      .i_lookup_mshr_sectors (i_lookup_mshr_sectors),
      .i_lookup_mshr_merge_ok(i_lookup_mshr_merge_ok),
      .i_lookup_wb_hit       (i_lookup_wb_hit),
      .i_lookup_wb_idx       (i_lookup_wb_idx),
      .i_lookup_held_ways    (i_lookup_held_ways),
      .i_mshr_free           (i_mshr_free),
      .i_mshr_free_idx       (i_mshr_free_idx),
      .i_wb_free             (i_wb_free),
      .i_wb_free_idx         (i_wb_free_idx),
      .i_mshr_installed      (mshr_installed),
      .o_alloc_valid         (o_alloc_valid),
      .o_alloc               (o_alloc),
      .o_merge_valid         (o_merge_valid),
      .o_merge_idx           (o_merge_idx),
      .o_merge_sectors       (o_merge_sectors),
      .o_mshr_release        (mshr_release),
      .o_pass                (decide),
      .i_p2_window           (p2_window),
      .i_lookup_mshr_window  (mshr_window),
      .i_lookup_mshr_gen     (mshr_gen),
      .i_gen                 (i_gen),
      .i_window_hold         (i_window_hold),
      .i_wt_free             (i_wt_free),
      .i_wt_lookup_hit       (i_wt_lookup_hit)
  );

  // P3 to P5 data side
  rl_l2_pipe_data u_data (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_p3           (p3),
      .i_p4           (p4),
      .i_p5           (p5),
      .o_pl_idx       (pl_rd_idx),
      .i_pl_data      (pl_rd_data),
      .i_pl_mask      (pl_rd_mask),
      .o_op_idx       (pl_op_idx),
      .i_op_data      (pl_op_data),
      .i_fill_data    (i_fill.data),
      .o_p4_state     (p4_state),
      .o_wb_data_valid(o_wb_data_valid),
      .o_wb_data      (o_wb_data),
      .o_rsp_valid    (o_rsp_valid),
      .o_rsp          (o_rsp),
      .i_ack          (i_wt_ack),
      .o_ack_take     (o_wt_ack_take),
      .o_wt_push_valid(o_wt_push_valid),
      .o_wt_push      (o_wt_push)
  );

endmodule
