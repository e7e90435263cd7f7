// Formal harness of rl_l2_pipe_replay: no entry is lost or duplicated, and
// entries of one line are released in arrival order. The head of a line is
// released when no older entry of its line is left, and a follower only
// while every older entry of its line is in flight, its predecessor in P1. A small model of P0 to P3
// around the queue takes picks or new requests, one pass a stage, and reports
// each pass's outcome at P3 three cycles after P0. With PROGRESS, a ready chain
// head is also checked to be passed over by at most 2 * DEPTH + 1 releases of
// its own tile, whatever the credits do.
module rl_fv_l2_pipe_replay
  import rl_pkg::*;
  import rl_l2_pipe_pkg::*;
#(
    // Four entries, two fewer than the RL_FORMAL queue, so that a line's chain
    // can fill the queue in few cycles
    parameter  int unsigned DEPTH = 4,
    // Helper invariants for k-induction
    parameter  bit          INVARIANTS = 1'b1,
    parameter  bit          PROGRESS = 1'b0,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic      [    LADDR_W-1:0] i_cam_laddr,
    input logic      [       N_CU-1:0] i_credit_one,
    input logic      [       N_CU-1:0] i_credit_two,
    input logic      [   N_SECTOR-1:0] i_busy_cols,
    input logic                        i_busy_bv,
    input logic                        i_busy_rsp,
    // P0: take the pick, or issue a new request
    input logic                        i_take,
    input logic                        i_new,
    input l2_desc_t                    i_new_desc,
    // P3: a queued pass completes, or a new request goes to the queue
    input logic                        i_done,
    input logic                        i_enq,
    input l2_wait_e                    i_wait,
    input logic      [ WAIT_IDX_W-1:0] i_wait_idx,
    input logic                        i_served,
    input logic      [   L2_GEN_W-1:0] i_served_gen,
    // Wake-ups
    input logic                        i_install_valid,
    input logic      [  L2_MSHR_W-1:0] i_install_idx,
    input logic      [   N_SECTOR-1:0] i_install_err,
    input logic                        i_release_valid,
    input logic                        i_wb_release_valid,
    input logic      [    L2_WB_W-1:0] i_wb_release_idx,
    input logic                        i_window_hold
);

  // Model of P1 to P3, one pass a stage
  typedef struct packed {
    logic                valid;
    logic                queued;
    logic                qerr;
    logic                follow;
    logic [RQ_IDX_W-1:0] idx;
    logic [RQ_IDX_W-1:0] pred;
    l2_desc_t            desc;
  } pass_t;

  logic                  pick_valid;
  logic [  RQ_IDX_W-1:0] pick_idx;
  l2_desc_t              pick_desc;
  logic                  pick_err;
  logic                  pick_follow;
  logic                  pick_slot_ok;
  logic                  cam_hit;
  logic [  RQ_CNT_W-1:0] free_count;
  logic                  take;
  pass_t                 p1_r;
  pass_t                 p2_r;
  pass_t                 p3_r;
  pass_t                 p0;
  logic                  upd_valid;
  logic                  upd_new;
  logic                  upd_done;
  l2_desc_t              upd_desc;

  assign take = i_take;

  always_comb begin
    upd_new  = !p3_r.queued;
    upd_done = p3_r.queued && i_done;
    upd_valid = p3_r.valid && (p3_r.queued || i_enq);
    upd_desc = p3_r.desc;
    upd_desc.served = i_served;
    upd_desc.served_gen = i_served_gen;
  end

  rl_l2_pipe_replay #(
      .DEPTH(DEPTH)
  ) u_replay (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cam_laddr       (i_cam_laddr),
      .o_cam_hit         (cam_hit),
      .i_credit_one      (i_credit_one),
      .i_credit_two      (i_credit_two),
      .i_busy_cols       (i_busy_cols),
      .i_busy_bv         (i_busy_bv),
      .i_busy_rsp        (i_busy_rsp),
      .o_pick_valid      (pick_valid),
      .o_pick_idx        (pick_idx),
      .o_pick_desc       (pick_desc),
      .o_pick_err        (pick_err),
      .o_pick_follow     (pick_follow),
      .o_pick_slot_ok    (pick_slot_ok),
      .i_pick_take       (take),
      .i_p1_valid        (p1_r.valid && p1_r.queued && !p1_r.qerr),
      .i_p1_idx          (p1_r.idx),
      .i_p1_desc         (p1_r.desc),
      .i_upd_valid       (upd_valid),
      .i_upd_new         (upd_new),
      .i_upd_idx         (p3_r.idx),
      .i_upd_done        (upd_done),
      .i_upd_wait        (i_wait),
      .i_upd_wait_idx    (i_wait_idx),
      .i_upd_desc        (upd_desc),
      .i_install_valid   (i_install_valid),
      .i_install_idx     (i_install_idx),
      .i_install_err     (i_install_err),
      .i_release_valid   (i_release_valid),
      .i_wb_release_valid(i_wb_release_valid),
      .i_wb_release_idx  (i_wb_release_idx),
      .i_window_hold     (i_window_hold),
      .o_free_count      (free_count)
  );

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!i_rst_n);
    end
  end

  logic check;
  assign check = started && i_rst_n;

  // Reference state per entry: in use, released and not yet back, line
  // address and tag of the request, and which entries arrived before it
  logic [   DEPTH-1:0]              ref_valid_r;
  logic [   DEPTH-1:0]              ref_flight_r;
  logic [ LADDR_W-1:0]              ref_laddr_r [DEPTH];
  logic [   TAG_W-1:0]              ref_tag_r   [DEPTH];
  logic [   DEPTH-1:0][DEPTH-1:0]   older_r;
  logic                             enq;
  logic                             retire;
  logic                             replay;
  logic [RQ_IDX_W-1:0]              alloc_idx;
  logic [   CNT_W-1:0]              ref_count;
  logic [   CNT_W-1:0]              new_in_flight;
  logic                             retired_r;
  logic [RQ_IDX_W-1:0]              retired_idx_r;

  assign enq       = upd_valid && upd_new;
  assign retire    = upd_valid && !upd_new && upd_done;
  assign replay    = upd_valid && !upd_new && !upd_done;
  assign alloc_idx = u_replay.alloc_idx;

  always_comb begin
    ref_count = '0;
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      ref_count = ref_count + CNT_W'(ref_valid_r[idx]);
    end
    new_in_flight = CNT_W'(p1_r.valid && !p1_r.queued) + CNT_W'(p2_r.valid && !p2_r.queued)
                  + CNT_W'(p3_r.valid && !p3_r.queued);
  end

  always_comb begin
    p0 = '0;
    if (take) begin
      p0.valid  = 1'b1;
      p0.queued = 1'b1;
      p0.qerr   = pick_err;
      p0.follow = pick_follow;
      p0.idx    = pick_idx;
      p0.pred   = u_replay.entry_r[pick_idx].pred;
      p0.desc   = pick_desc;
    end else if (i_new) begin
      p0.valid = 1'b1;
      p0.desc  = i_new_desc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r          <= '0;
      p2_r          <= '0;
      p3_r          <= '0;
      ref_valid_r   <= '0;
      ref_flight_r  <= '0;
      older_r       <= '0;
      retired_r     <= 1'b0;
      retired_idx_r <= '0;
    end else begin
      p1_r          <= p0;
      p2_r          <= p1_r;
      p3_r          <= p2_r;
      retired_r     <= retire;
      retired_idx_r <= p3_r.idx;
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        if (take && (pick_idx == RQ_IDX_W'(idx))) begin
          ref_flight_r[idx] <= 1'b1;
        end
        if ((retire || replay) && (p3_r.idx == RQ_IDX_W'(idx))) begin
          ref_flight_r[idx] <= 1'b0;
        end
        if (retire && (p3_r.idx == RQ_IDX_W'(idx))) begin
          ref_valid_r[idx] <= 1'b0;
        end
        if (retire) begin
          older_r[idx][p3_r.idx] <= 1'b0;
        end
        if (enq && (alloc_idx == RQ_IDX_W'(idx))) begin
          ref_valid_r[idx]  <= 1'b1;
          ref_flight_r[idx] <= 1'b0;
          older_r[idx]      <= ref_valid_r & ~(retire ? (DEPTH'(1) << p3_r.idx) : '0);
        end else if (enq) begin
          older_r[idx][alloc_idx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enq) begin
      ref_laddr_r[alloc_idx] <= p3_r.desc.hdr.laddr;
      ref_tag_r[alloc_idx]   <= p3_r.desc.hdr.id.tag;
    end
  end

  // Environment. P0 takes only an offered pick, and a new request only
  // while the queue has room for it and for every new request ahead of it.
  // A follower completes only right behind its predecessor's completion,
  // because P2 sends it back when its predecessor replays.
  always_comb begin
    if (check) begin
      assume (!i_take || pick_valid);
      assume (!(i_take && i_new));
      assume (!i_new || (32'(ref_count) + 32'(new_in_flight) < DEPTH));
      assume (!(p3_r.valid && p3_r.queued && p3_r.follow && i_done)
              || (retired_r && (retired_idx_r == p3_r.pred)));
    end
  end

  // Properties
  logic [DEPTH-1:0] same_line_older;
  logic             pick_in_order;

  always_comb begin
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      same_line_older[idx] = older_r[pick_idx][idx] && ref_valid_r[idx]
                             && (ref_laddr_r[idx] == ref_laddr_r[pick_idx]);
    end
    pick_in_order = (same_line_older == '0)
                    || (pick_follow && p1_r.valid && p1_r.queued
                        && ((same_line_older & ~ref_flight_r) == '0)
                        && same_line_older[p1_r.idx]);
  end

  always_comb begin
    if (check) begin
      p_count : assert (32'(u_replay.free_count_r) == DEPTH - 32'(ref_count));
      p_count_out : assert ((free_count == u_replay.free_count_r) || (free_count == '0));
      p_no_overwrite : assert (!enq || !ref_valid_r[alloc_idx]);
      p_alloc_range : assert (!enq || (32'(alloc_idx) < DEPTH));
      p_pick_range : assert (!pick_valid || (32'(pick_idx) < DEPTH));
      p_pick_held : assert (!take || ref_valid_r[pick_idx]);
      p_pick_once : assert (!take || !ref_flight_r[pick_idx]);
      p_pick_line : assert (!take || (pick_desc.hdr.laddr == ref_laddr_r[pick_idx]));
      p_pick_tag : assert (!take || (pick_desc.hdr.id.tag == ref_tag_r[pick_idx]));
      p_pick_order : assert (!take || pick_in_order);
      p_outcome_held : assert (!(upd_valid && !upd_new) || (ref_valid_r[p3_r.idx] && ref_flight_r[p3_r.idx]));
    end
  end

  // Invariants on the queue's own state that make the properties inductive:
  // entries match the reference, each line's entries form one chain in
  // arrival order, and the passes in P1 to P3 are exactly the released ones
  logic [DEPTH-1:0] in_stage;
  logic [DEPTH-1:0] younger_same;

  always_comb begin
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      younger_same[idx] = 1'b0;
      for (int unsigned other = 0; other < DEPTH; other++) begin
        younger_same[idx] = younger_same[idx] || (ref_valid_r[other] && older_r[other][idx]
                                                  && (ref_laddr_r[other] == ref_laddr_r[idx]));
      end
      in_stage[idx] = (p1_r.valid && p1_r.queued && (p1_r.idx == RQ_IDX_W'(idx)))
                      || (p2_r.valid && p2_r.queued && (p2_r.idx == RQ_IDX_W'(idx)))
                      || (p3_r.valid && p3_r.queued && (p3_r.idx == RQ_IDX_W'(idx)));
    end
  end

  always_comb begin
    if (check && INVARIANTS) begin
      assert (!(p1_r.valid && p1_r.queued && p2_r.valid && p2_r.queued && (p1_r.idx == p2_r.idx)));
      assert (!(p1_r.valid && p1_r.queued && p3_r.valid && p3_r.queued && (p1_r.idx == p3_r.idx)));
      assert (!(p2_r.valid && p2_r.queued && p3_r.valid && p3_r.queued && (p2_r.idx == p3_r.idx)));
      assert (!(p1_r.valid && p1_r.queued) || (32'(p1_r.idx) < DEPTH));
      assert (!(p2_r.valid && p2_r.queued) || (32'(p2_r.idx) < DEPTH));
      assert (!(p3_r.valid && p3_r.queued) || (32'(p3_r.idx) < DEPTH));
      // A follower runs one stage behind its predecessor
      assert (!(p1_r.valid && p1_r.queued && p1_r.follow)
              || (p2_r.valid && p2_r.queued && (p2_r.idx == p1_r.pred)));
      assert (!(p2_r.valid && p2_r.queued && p2_r.follow)
              || (p3_r.valid && p3_r.queued && (p3_r.idx == p2_r.pred)));
      assert (!(p3_r.valid && p3_r.queued && p3_r.follow) || (retired_idx_r == p3_r.pred));
      assert (!retired_r || !ref_valid_r[retired_idx_r]);
      assert (!(p1_r.valid && p1_r.queued && p1_r.follow) || (u_replay.entry_r[p1_r.idx].pred_valid
              && (u_replay.entry_r[p1_r.idx].pred == p1_r.pred)));
      assert (!(p2_r.valid && p2_r.queued && p2_r.follow) || (u_replay.entry_r[p2_r.idx].pred_valid
              && (u_replay.entry_r[p2_r.idx].pred == p2_r.pred)));
      assert (!(p3_r.valid && p3_r.queued && p3_r.follow) || !ref_valid_r[p3_r.pred]
              || (u_replay.entry_r[p3_r.idx].pred_valid && (u_replay.entry_r[p3_r.idx].pred == p3_r.pred)));
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        assert (u_replay.entry_r[idx].valid == ref_valid_r[idx]);
        assert (u_replay.entry_r[idx].issued == ref_flight_r[idx]);
        assert (ref_flight_r[idx] == in_stage[idx]);
        assert (!older_r[idx][idx]);
        if (ref_valid_r[idx]) begin
          assert (u_replay.entry_r[idx].tail == !younger_same[idx]);
          assert (u_replay.laddr_r[idx] == ref_laddr_r[idx]);
          assert (u_replay.info_r[idx].id.tag == ref_tag_r[idx]);
          assert (!u_replay.entry_r[idx].pred_valid
                  || (32'(u_replay.entry_r[idx].pred) < DEPTH));
        end
        for (int unsigned other = 0; other < DEPTH; other++) begin
          if (ref_valid_r[idx] && ref_valid_r[other] && (idx != other)) begin
            assert (older_r[idx][other] != older_r[other][idx]);
            for (int unsigned third = 0; third < DEPTH; third++) begin
              if (older_r[idx][other] && older_r[other][third]) begin
                assert (older_r[idx][third]);
              end
            end
            // The oldest entry of a line heads its chain, and every other
            // entry links to the next older one of its line
            if (older_r[idx][other] && (ref_laddr_r[idx] == ref_laddr_r[other])) begin
              assert (u_replay.entry_r[idx].pred_valid);
              assert (!u_replay.entry_r[other].tail);
            end
          end
          if (ref_valid_r[idx] && u_replay.entry_r[idx].pred_valid
              && (u_replay.entry_r[idx].pred == RQ_IDX_W'(other))) begin
            assert (ref_valid_r[other] && older_r[idx][other]
                    && (ref_laddr_r[other] == ref_laddr_r[idx]));
            for (int unsigned third = 0; third < DEPTH; third++) begin
              if (ref_valid_r[third] && older_r[idx][third]
                  && (ref_laddr_r[third] == ref_laddr_r[idx])) begin
                assert ((third == other) || older_r[other][third]);
              end
            end
          end
          if (!ref_valid_r[idx]) begin
            assert (!older_r[other][idx]);
          end
        end
      end
    end
  end

  // Progress: releases of other entries of its tile while an entry is a ready
  // chain head
  localparam int unsigned PASS_MAX = 2 * DEPTH + 1;
  localparam int unsigned PASS_W = $clog2(PASS_MAX + 2);

  logic [PASS_W-1:0] passed_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        passed_r[idx] <= '0;
      end
    end else begin
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        if (!u_replay.head_ready[idx]) begin
          passed_r[idx] <= '0;
        end else if (take && (pick_idx != RQ_IDX_W'(idx))
                     && (u_replay.info_r[pick_idx].src == u_replay.info_r[idx].src)
                     && (passed_r[idx] <= PASS_W'(PASS_MAX))) begin
          passed_r[idx] <= passed_r[idx] + 1'b1;
        end
      end
    end
  end

  logic [DEPTH-1:0] pass_ok;

  always_comb begin
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      pass_ok[idx] = passed_r[idx] <= PASS_W'(PASS_MAX);
    end
    if (check && PROGRESS) begin
      p_pass_bound : assert (&pass_ok);
    end
  end

  // Reachability: a full queue, a replay that keeps its place, a follower
  // released behind its predecessor, and an entry reused
  logic reused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reused_r <= 1'b0;
    end else if (retire) begin
      reused_r <= 1'b1;
    end
  end

  always_comb begin
    if (check) begin
      c_full : cover (ref_count == CNT_W'(DEPTH));
      c_replay_chain : cover (replay && (older_r != '0));
      c_follow : cover (take && pick_follow);
      c_reuse : cover (reused_r && enq && (ref_count == CNT_W'(DEPTH - 1)));
    end
  end

endmodule
