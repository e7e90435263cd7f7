// Tag pipeline of one L2 bank. The front (rl_l2_pipe_front) runs P0 and P1,
// the decision (rl_l2_pipe_decide) runs P2, and P3 to P5 live in
// rl_l2_pipe_data. We keep the stage registers, the tag array, the LRU bits
// and the window kind and generation of every MSHR here, and write tag state
// at P4, once a store's byte-valid row is known.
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

  // Initialization walk
  logic                          init_done_r;
  logic       [    L2_SET_W-1:0] init_set_r;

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
  logic                          rq_take;
  logic                          rq_upd_valid;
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
  l2_issue_t                     p1_r;
  logic       [   TAG_ROW_W-1:0] tag_rdata;
  l2_way_t                       p1_ways        [ L2_WAYS];
  logic       [     L2_WAYS-1:0] p1_tag_match;
  logic       [     N_OLDER-1:0] p1_same_set;
  logic       [     N_OLDER-1:0] p1_same_line;
  logic                          p1_window;

  // P2
  l2_issue_t                     p2_r;
  l2_way_t                       p2_ways_r      [ L2_WAYS];
  logic       [     L2_WAYS-1:0] p2_tag_match_r;
  logic       [      PLRU_W-1:0] p2_lru_r;
  logic                          p2_cam_hit_r;
  logic       [     N_OLDER-1:0] p2_same_set_r;
  logic       [     N_OLDER-1:0] p2_same_line_r;
  logic                          p2_window_r;
  logic                          mshr_installed;
  logic                          mshr_release;
  l2_pass_t                      decide;

  // P3 to P6
  l2_pass_t                      p3_r;
  l2_pass_t                      p4_r;
  l2_pass_t                      p5_r;
  l2_way_t                       p4_state;
  l2_way_t                       p5_state_r;
  l2_tag_wr_t                    p6_r;

  // Tag array write port
  logic                          tag_we;
  logic       [    L2_SET_W-1:0] tag_waddr;
  logic       [   TAG_ROW_W-1:0] tag_wdata;
  logic       [   TAG_ROW_W-1:0] tag_wmask;
  logic       [     L2_WAYS-1:0] p4_ways;

  // LRU
  logic       [      PLRU_W-1:0] lru_r          [ L2_SETS];

  // MSHRs whose fill is installed but which still hold their way
  logic       [    L2_MSHRS-1:0] installed_r;
  logic                          fill_installed;

  // Window kind and generation of every MSHR, from its allocation
  logic       [    L2_MSHRS-1:0] mshr_window_r;
  logic       [    L2_GEN_W-1:0] mshr_gen_r     [L2_MSHRS];

  // Initialization walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_set_r  <= '0;
    end else if (!init_done_r) begin
      init_set_r <= init_set_r + 1'b1;
      if (init_set_r == L2_SET_W'(L2_SETS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // Bank input and payload buffer
  rl_l2_pipe_input u_input (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (init_done_r),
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
      .i_free_idx  (p4_r.desc.pidx)
  );

  // Replay queue
  assign rq_upd_done  = !((p3_r.act == ACT_REPLAY) || (p3_r.act == ACT_MISS)
                          || (p3_r.act == ACT_MERGE));
  assign rq_upd_valid = p3_r.valid && (p3_r.act != ACT_FILL) && (p3_r.queued || !rq_upd_done);

  rl_l2_pipe_replay u_replay (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cam_laddr       (p1_r.desc.hdr.laddr),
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
      .i_pick_take       (rq_take),
      .i_p1_valid        (p1_r.valid && p1_r.queued && !p1_r.qerr),
      .i_p1_idx          (p1_r.qidx),
      .i_p1_desc         (p1_r.desc),
      .i_upd_valid       (rq_upd_valid),
      .i_upd_new         (!p3_r.queued),
      .i_upd_idx         (p3_r.qidx),
      .i_upd_done        (rq_upd_done),
      .i_upd_wait        (p3_r.wait_kind),
      .i_upd_wait_idx    (p3_r.wait_idx),
      .i_upd_desc        (p3_r.desc),
      .i_install_valid   (fill_installed),
      .i_install_idx     (p5_r.mshr),
      .i_install_err     (p5_r.fill_err),
      .i_release_valid   (o_fill_done_valid),
      .i_wb_release_valid(i_wb_release_valid),
      .i_wb_release_idx  (i_wb_release_idx),
      .o_free_count      (rq_free)
  );

  // P0 and P1
  rl_l2_pipe_front u_front (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (init_done_r),
      .i_rsp_credit   (i_rsp_credit),
      .o_rsp_room     (o_rsp_room),
      .o_credit_one   (credit_one),
      .o_credit_two   (credit_two),
      .i_fill_valid   (i_fill_valid),
      .i_fill         (i_fill),
      .i_replay_valid (rq_pick_valid),
      .i_replay_idx   (rq_pick_idx),
      .i_replay_desc  (rq_pick_desc),
      .i_replay_err   (rq_pick_err),
      .i_replay_follow(rq_pick_follow),
      .o_replay_take  (rq_take),
      .i_input_valid  (in_valid),
      .i_input_desc   (in_desc),
      .o_input_take   (in_take),
      .o_busy_cols    (busy_cols),
      .o_busy_bv      (busy_bv),
      .o_busy_rsp     (busy_rsp),
      .o_issue        (issue),
      .i_p1           (p1_r),
      .i_p2           (p2_r),
      .i_p3           (p3_r),
      .i_p4           (p4_r),
      .i_p5           (p5_r),
      .i_tag_row      (tag_rdata),
      .o_p1_ways      (p1_ways),
      .o_p1_tag_match (p1_tag_match),
      .o_p1_same_set  (p1_same_set),
      .o_p1_same_line (p1_same_line),
      .i_ack_valid    (i_wt_ack_valid),
      .i_ack_dst      (i_wt_ack.rsp.dst),
      .i_sweep_start  (i_sweep_start),
      .i_scrub_urgent (i_scrub_urgent),
      .o_sweep_active (o_sweep_active),
      .o_sweep_done   (o_sweep_done),
      .i_window_base  (i_window_base),
      .i_window_limit (i_window_limit),
      .i_window_enable(i_window_enable),
      .o_p1_window    (p1_window)
  );

  // Stage registers of P1 and P2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r <= '0;
    end else begin
      p1_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_r <= '0;
    end else begin
      p2_r <= p1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_ways_r      <= p1_ways;
    p2_tag_match_r <= p1_tag_match;
    p2_lru_r       <= lru_r[l2_set_of(p1_r.desc.hdr.laddr)];
    p2_cam_hit_r   <= rq_cam_hit;
    p2_same_set_r  <= p1_same_set;
    p2_same_line_r <= p1_same_line;
    p2_window_r    <= p1_window;
  end

  // P2
  rl_l2_pipe_decide #(
      .BANK(BANK)
  ) u_decide (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_p2                  (p2_r),
      .i_p2_ways             (p2_ways_r),
      .i_p2_tag_match        (p2_tag_match_r),
      .i_p2_lru              (p2_lru_r),
      .i_p2_cam_hit          (p2_cam_hit_r),
      .i_p2_same_set         (p2_same_set_r),
      .i_p2_same_line        (p2_same_line_r),
      .i_p3                  (p3_r),
      .i_p4                  (p4_r),
      .i_p5                  (p5_r),
      .i_p5_state            (p5_state_r),
      .i_p6                  (p6_r),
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
      .i_p2_window           (p2_window_r),
      .i_lookup_mshr_window  (mshr_window_r[i_lookup_mshr_idx]),
      .i_lookup_mshr_gen     (mshr_gen_r[i_lookup_mshr_idx]),
      .i_gen                 (i_gen),
      .i_window_hold         (i_window_hold),
      .i_wt_free             (i_wt_free),
      .i_wt_lookup_hit       (i_wt_lookup_hit)
  );

  assign o_lookup_laddr = p2_r.desc.hdr.laddr;
  assign mshr_installed = i_lookup_mshr_hit && installed_r[i_lookup_mshr_idx];

  // P3 to P6
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_r <= '0;
      p4_r <= '0;
      p5_r <= '0;
      p6_r <= '0;
    end else begin
      p3_r       <= decide;
      p4_r       <= p3_r;
      p5_r       <= p4_r;
      p6_r.valid <= p5_r.valid && p5_r.tw_valid;
      p6_r.set   <= l2_set_of(p5_r.desc.hdr.laddr);
      p6_r.ways  <= tw_ways_of(p5_r);
      p6_r.state <= p5_state_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p5_state_r <= p4_state;
  end

  // LRU update at P3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned set = 0; set < L2_SETS; set++) begin
        lru_r[set] <= '0;
      end
    end else if (p3_r.valid && p3_r.lru_touch) begin
      lru_r[l2_set_of(p3_r.desc.hdr.laddr)] <=
          plru_touch(lru_r[l2_set_of(p3_r.desc.hdr.laddr)], p3_r.way);
    end
  end

  // Tag array: the walk clears every set, then P4 writes one way, or the
  // ways a scrub pass clears
  assign p4_ways = tw_ways_of(p4_r);

  always_comb begin
    tag_we    = !init_done_r || (p4_r.valid && p4_r.tw_valid);
    tag_waddr = init_done_r ? l2_set_of(p4_r.desc.hdr.laddr) : init_set_r;
    tag_wdata = init_done_r ? {L2_WAYS{p4_state}} : '0;
    tag_wmask = '1;
    if (init_done_r) begin
      tag_wmask = '0;
      for (int unsigned way = 0; way < L2_WAYS; way++) begin
        if (p4_ways[way]) begin
          tag_wmask[way*WAY_STATE_W+:WAY_STATE_W] = '1;
        end
      end
    end
  end

  rl_ram_1r1w #(
      .DEPTH(L2_SETS),
      .WIDTH(TAG_ROW_W)
  ) u_tags (
      .i_clk  (i_clk),
      .i_re   (issue.valid),
      .i_raddr(l2_set_of(issue.desc.hdr.laddr)),
      .o_rdata(tag_rdata),
      .i_we   (tag_we),
      .i_waddr(tag_waddr),
      .i_wdata(tag_wdata),
      .i_wmask(tag_wmask)
  );

  // P3 to P5 data side
  assign pl_free_valid = p4_r.valid
                         && ((p4_r.act == ACT_STORE) || (p4_r.act == ACT_ATOMIC)
                             || (p4_r.act == ACT_RSP_ERR))
                         && ((p4_r.desc.hdr.op == OP_STORE) || (p4_r.desc.hdr.op == OP_ATOMIC));

  rl_l2_pipe_data u_data (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_p3           (p3_r),
      .i_p4           (p4_r),
      .i_p5           (p5_r),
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

  // Window passes decided and not yet handed to the MSHR file or the
  // write-through unit
  assign o_window_busy = window_pass(p3_r) || window_pass(p4_r) || window_pass(p5_r);

  // Only the kind of the pass is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic window_pass(input l2_pass_t pass);
    return pass.valid && pass.window && ((pass.act == ACT_MISS) || (pass.act == ACT_MERGE)
                                         || pass.wt);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One pulse per atomic performed, as it writes its sector
  assign o_atomic_done     = p5_r.valid && (p5_r.act == ACT_ATOMIC);

  // Fill accepted at P4 and installed at P5. Its MSHR, and with it the way,
  // stays held until the first request to the line is past P2. Freeing it at
  // P5 let requests that wait for a way evict the line before its own loads
  // replayed, and a set with more misses than ways could thrash for ever.
  assign o_fill_ready      = p4_r.valid && (p4_r.act == ACT_FILL);
  assign fill_installed    = p5_r.valid && (p5_r.act == ACT_FILL);
  assign o_fill_done_valid = mshr_release;
  assign o_fill_done_idx   = i_lookup_mshr_idx;

  always_ff @(posedge i_clk) begin
    if (o_alloc_valid && (o_alloc.sectors != '0)) begin
      mshr_window_r[i_mshr_free_idx] <= o_alloc.window;
      mshr_gen_r[i_mshr_free_idx]    <= o_alloc.gen;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      installed_r <= '0;
    end else begin
      if (fill_installed) begin
        installed_r[p5_r.mshr] <= 1'b1;
      end
      if (mshr_release) begin
        installed_r[i_lookup_mshr_idx] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [2:0] fill_atomic_ahead;

  assign fill_atomic_ahead = {
    p5_r.valid && p2_same_line_r[OLD_P5] && (p5_r.act == ACT_ATOMIC),
    p4_r.valid && p2_same_line_r[OLD_P4] && (p4_r.act == ACT_ATOMIC),
    p3_r.valid && p2_same_line_r[OLD_P3] && (p3_r.act == ACT_ATOMIC)
  };


  a_install_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_installed |-> !installed_r[p5_r.mshr])
  else $error("rl_l2_pipe: fill installed twice for one MSHR");

  a_release_after_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_done_valid |-> installed_r[o_fill_done_idx])
  else $error("rl_l2_pipe: MSHR released before its fill was installed");

  a_fill_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_ready |-> i_fill_valid)
  else $error("rl_l2_pipe: fill pass without its fill at P4");

  a_fill_no_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_r.valid && p2_r.fill |-> !(p3_r.valid && p2_same_line_r[OLD_P3] && (p3_r.act == ACT_STORE)))
  else $error("rl_l2_pipe: store ahead of a fill to its line");

  a_fill_no_atomic_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_r.valid && p2_r.fill |-> (fill_atomic_ahead == '0))
  else $error("rl_l2_pipe: atomic ahead of a fill to its line");
`endif

endmodule
