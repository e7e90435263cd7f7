// Formal harness of rl_scope at the RL_FORMAL sizes (two warps, three for the
// fairness task). The harness counts every store and atomic the engine hands
// to the pipeline and every acknowledgment that comes back, per warp and
// epoch, and splits them into those older than the warp's pending release and
// the younger ones. The solver decides which class each acknowledgment
// belongs to, so a younger store that shares the release's epoch can be
// acknowledged first.
module rl_fv_scope
  import rl_pkg::*;
#(
    // Longest run of cycles with a request offered and the pipeline not ready
    parameter  int unsigned STALL = 1,
    // Cycles from the moment a release may go to its completion
    parameter  int unsigned BOUND = 8,
    // Stores and atomics of one warp and epoch the network can hold
    parameter  int unsigned CAP = 255,
    // The safety task leaves out the bound, which BMC checks to a depth
    parameter  bit          CHECK_BOUND = 1'b1,
    // The fairness task, at three warps, counts how often a warp is passed over
    parameter  bit          CHECK_FAIR = 1'b0,
    localparam int unsigned NET_W = 9,
    localparam int unsigned STALL_W = $clog2(STALL + 2),
    localparam int unsigned BOUND_W = $clog2(BOUND + 2)
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_req_valid,
    input cu_req_t              i_req,
    input logic                 i_req_ready,
    input logic                 i_p1_busy,
    input logic [   WARP_W-1:0] i_p1_warp,
    input logic                 i_wait_busy,
    input logic [   WARP_W-1:0] i_wait_warp,
    input logic                 i_push,
    input logic [   BANK_W-1:0] i_push_bank,
    input logic                 i_load_queued,
    input logic                 i_load_merged,
    input logic [   WARP_W-1:0] i_load_warp,
    input logic                 i_alloc,
    input logic [L1_MSHR_W-1:0] i_alloc_idx,
    input logic [L1_MSHR_W-1:0] i_merge_idx,
    input logic [   N_BANK-1:0] i_xreq_grant,
    input logic                 i_beat_valid,
    input logic [   WARP_W-1:0] i_beat_warp,
    input logic [    TAG_W-1:0] i_beat_tag,
    input logic                 i_beat_last,
    input logic                 i_beat_take,
    input logic                 i_cu_rsp_valid,
    input logic [   WARP_W-1:0] i_cu_rsp_warp,
    input logic                 i_cu_rsp_ack,
    input logic                 i_cu_rsp_epoch,
    // Whether an acknowledgment is of a store older than the pending release
    input logic                 i_ack_older,
    input logic                 i_err_rsp_valid,
    input cu_rsp_t              i_err_rsp,
    input logic                 i_slot_ready,
    input logic                 i_sys_acq_done,
    input logic                 i_clear_take
);

  logic          req_ready;
  logic          out_valid;
  cu_req_t       out_req;
  logic          out_epoch;
  logic          err_rsp_ready;
  logic          slot_valid;
  cu_rsp_t       slot_rsp;
  logic          beat_hold;
  logic          flash;
  logic          clear_valid;
  logic [LADDR_W-1:0] clear_laddr;
  logic [N_SECTOR-1:0] clear_sectors;
  logic          sys_acq_req;
  logic          release_valid;
  logic   [15:0] release_wait;

  rl_scope u_scope (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req_valid    (i_req_valid),
      .o_req_ready    (req_ready),
      .i_req          (i_req),
      .o_req_valid    (out_valid),
      .i_req_ready    (i_req_ready),
      .o_req          (out_req),
      .o_req_epoch    (out_epoch),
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
      .o_beat_hold    (beat_hold),
      .i_cu_rsp_valid (i_cu_rsp_valid),
      .i_cu_rsp_warp  (i_cu_rsp_warp),
      .i_cu_rsp_ack   (i_cu_rsp_ack),
      .i_cu_rsp_epoch (i_cu_rsp_epoch),
      .i_err_rsp_valid(i_err_rsp_valid),
      .o_err_rsp_ready(err_rsp_ready),
      .i_err_rsp      (i_err_rsp),
      .o_slot_valid   (slot_valid),
      .o_slot_rsp     (slot_rsp),
      .i_slot_ready   (i_slot_ready),
      .o_flash        (flash),
      .o_clear_valid  (clear_valid),
      .i_clear_take   (i_clear_take),
      .o_clear_laddr  (clear_laddr),
      .o_clear_sectors(clear_sectors),
      .o_sys_acq_req  (sys_acq_req),
      .i_sys_acq_done (i_sys_acq_done),
      .o_release_valid(release_valid),
      .o_release_wait (release_wait)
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

  // Request classes
  logic take;
  logic in_release;
  logic in_two;
  logic rel_accept;
  logic sent;
  logic out_release;
  logic ack;

  assign take        = i_req_valid && req_ready;
  assign in_release  = (i_req.hdr.sem == SEM_RELEASE) || (i_req.hdr.sem == SEM_ACQ_REL);
  assign in_two      = (|i_req.hdr.sectors[1:0]) && (|i_req.hdr.sectors[3:2]);
  assign rel_accept  = take && i_req.last && in_release;
  assign sent        = out_valid && i_req_ready && out_req.last
                       && ((out_req.hdr.op == OP_STORE) || (out_req.hdr.op == OP_ATOMIC));
  assign out_release = (out_req.hdr.sem == SEM_RELEASE) || (out_req.hdr.sem == SEM_ACQ_REL);
  assign ack         = i_cu_rsp_valid && i_cu_rsp_ack;

  // Stores and atomics in the network, per warp and epoch, older than the
  // pending release of their warp or younger
  logic [NET_W-1:0] older_r  [N_WARP][2];
  logic [NET_W-1:0] younger_r[N_WARP][2];
  logic [NET_W-1:0] older_total [N_WARP];

  always_comb begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      older_total[warp] = older_r[warp][0] + older_r[warp][1];
    end
  end

  // Pending release per warp: a fence answers on the slot, a parked access
  // completes when its last beat enters the pipeline
  logic [  N_WARP-1:0] pend_r;
  logic [  N_WARP-1:0] pend_fence_r;
  logic [  N_WARP-1:0] pend_sys_r;
  logic [  N_WARP-1:0] done;
  logic [  N_WARP-1:0] go;
  logic [  N_WARP-1:0] go_r;
  logic [BOUND_W-1:0]  wait_r[N_WARP];

  always_comb begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      done[warp] = pend_r[warp]
                   && (pend_fence_r[warp]
                       ? (slot_valid && i_slot_ready && !slot_rsp.err
                          && (slot_rsp.warp == WARP_W'(warp)))
                       : (sent && out_release && (out_req.hdr.warp == WARP_W'(warp))));
      go[warp] = pend_r[warp] && !pend_sys_r[warp] && (older_total[warp] == '0)
                 && (pend_fence_r[warp]
                     ? (u_scope.loads_clear[warp] && !u_scope.pipe_has[warp])
                     : u_scope.snap_clear[warp]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned warp = 0; warp < N_WARP; warp++) begin
        older_r[warp][0]   <= '0;
        older_r[warp][1]   <= '0;
        younger_r[warp][0] <= '0;
        younger_r[warp][1] <= '0;
        wait_r[warp]       <= '0;
      end
      pend_r       <= '0;
      pend_fence_r <= '0;
      pend_sys_r   <= '0;
      go_r         <= '0;
    end else begin
      for (int unsigned warp = 0; warp < N_WARP; warp++) begin
        for (int unsigned epoch = 0; epoch < 2; epoch++) begin
          logic [NET_W-1:0] older;
          logic [NET_W-1:0] younger;
          logic             here;
          older   = older_r[warp][epoch];
          younger = younger_r[warp][epoch];
          here    = (32'(out_req.hdr.warp) == warp) && (32'(out_epoch) == epoch);
          if (sent && here) begin
            younger = younger + 1'b1;
          end
          if (ack && (32'(i_cu_rsp_warp) == warp) && (32'(i_cu_rsp_epoch) == epoch)) begin
            if (i_ack_older) begin
              older = older - 1'b1;
            end else begin
              younger = younger - 1'b1;
            end
          end
          // Everything in the network is older than a release accepted now
          if (rel_accept && (32'(i_req.hdr.warp) == warp)) begin
            older   = older + younger;
            younger = '0;
          end
          older_r[warp][epoch]   <= older;
          younger_r[warp][epoch] <= younger;
        end

        if (done[warp]) begin
          pend_r[warp] <= 1'b0;
          go_r[warp]   <= 1'b0;
          wait_r[warp] <= '0;
        end else if (go[warp] || go_r[warp]) begin
          go_r[warp] <= 1'b1;
          if (wait_r[warp] != '1) begin
            wait_r[warp] <= wait_r[warp] + 1'b1;
          end
        end
        if (rel_accept && (32'(i_req.hdr.warp) == warp)) begin
          pend_r[warp]       <= 1'b1;
          pend_fence_r[warp] <= (i_req.hdr.op == OP_FENCE);
          pend_sys_r[warp]   <= (i_req.hdr.op == OP_FENCE) && (i_req.hdr.sem == SEM_ACQ_REL)
                                && (i_req.hdr.scope == SCOPE_SYSTEM);
        end
      end
    end
  end

  // Request protocol as the checker delivers it: known opcodes, scopes and
  // semantics, one beat for everything but a two-half store, whose second
  // beat is queued behind its first. A beat is held until taken, except that
  // the checker's fence register may be offered in front of a waiting beat
  // that is not the second beat of a store.
  logic        open_r;
  cu_req_hdr_t open_hdr_r;
  logic        hold_r;
  cu_req_t     hold_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
      hold_r <= 1'b0;
    end else begin
      if (take) begin
        open_r <= !i_req.last;
      end
      hold_r <= i_req_valid && !req_ready;
    end
    if (take) begin
      open_hdr_r <= i_req.hdr;
    end
    hold_req_r <= i_req;
  end

  always_comb begin
    if (check) begin
      assume (i_req.hdr.op <= OP_FENCE);
      assume (i_req.hdr.scope != 2'd3);
      assume ((i_req.hdr.op != OP_LOAD) || !in_release);
      assume ((i_req.hdr.op != OP_STORE)
              || (i_req.hdr.sem == SEM_RELAXED) || (i_req.hdr.sem == SEM_RELEASE));
      assume ((i_req.hdr.op != OP_FENCE) || (i_req.hdr.sem != SEM_RELAXED));
      assume ((i_req.hdr.op == OP_FENCE) || (i_req.hdr.sectors != '0));
      if (open_r) begin
        assume (i_req_valid && (i_req.hdr == open_hdr_r) && i_req.half && i_req.last);
      end else if ((i_req.hdr.op == OP_STORE) && in_two) begin
        assume (!i_req.half && !i_req.last);
      end else begin
        assume (i_req.last);
        assume ((i_req.hdr.op != OP_STORE) || (i_req.half == (i_req.hdr.sectors[1:0] == '0)));
        assume ((i_req.hdr.op != OP_ATOMIC)
                || (((i_req.hdr.sectors & (i_req.hdr.sectors - 1'b1)) == '0) && (i_req.half == (i_req.hdr.sectors[1:0] == '0))));
        assume ((i_req.hdr.op == OP_STORE) || (i_req.hdr.op == OP_ATOMIC) || !i_req.half);
      end
      if (hold_r) begin
        assume (i_req_valid && ((i_req == hold_req_r)
                || (!open_r && (hold_req_r.hdr.op != OP_FENCE) && (i_req.hdr.op == OP_FENCE))));
      end
    end
  end

  // Warps in range: the checker refuses a warp past N_WARP, and every other
  // warp field comes from a request it let through
  always_comb begin
    if (check) begin
      assume (32'(i_req.hdr.warp) < N_WARP);
      assume (32'(i_p1_warp) < N_WARP);
      assume (32'(i_wait_warp) < N_WARP);
      assume (32'(i_load_warp) < N_WARP);
      assume (32'(i_beat_warp) < N_WARP);
      assume (32'(i_cu_rsp_warp) < N_WARP);
      assume (32'(i_err_rsp.warp) < N_WARP);
    end
  end

  // The CU issues nothing for a warp whose fence or acquire is outstanding,
  // also while the fence's answer waits in the slot
  always_comb begin
    if (check) begin
      assume (!i_req_valid || !u_scope.fence_valid_r[warp_idx(i_req.hdr.warp)]);
      assume (!i_req_valid || !u_scope.fence_rsp_valid_r
              || (u_scope.fence_rsp_r.warp != i_req.hdr.warp));
      assume (!i_req_valid || !u_scope.acq_valid_r[warp_idx(i_req.hdr.warp)]);
    end
  end

  // Pipeline: ready at most STALL cycles late, never taking a store the
  // network has no room for
  logic [STALL_W-1:0] stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= '0;
    end else begin
      stall_r <= (out_valid && !i_req_ready) ? stall_r + 1'b1 : '0;
    end
  end

  logic [NET_W-1:0] out_net;

  assign out_net = older_r[warp_idx(out_req.hdr.warp)][out_epoch]
                 + younger_r[warp_idx(out_req.hdr.warp)][out_epoch];

  always_comb begin
    if (check) begin
      assume (!out_valid || i_req_ready || (32'(stall_r) < STALL));
      assume (!sent || (32'(out_net) < CAP));
    end
  end

  // Acknowledgments only for stores in the network, of the class chosen
  logic [NET_W-1:0] ack_older;
  logic [NET_W-1:0] ack_younger;

  assign ack_older   = older_r[warp_idx(i_cu_rsp_warp)][i_cu_rsp_epoch];
  assign ack_younger = younger_r[warp_idx(i_cu_rsp_warp)][i_cu_rsp_epoch];

  always_comb begin
    if (check) begin
      assume (!ack || (i_ack_older ? (ack_older != '0) : (ack_younger != '0)));
    end
  end

  // Rest of the tile: error beats carry err, the CU port refuses the slot
  // only after it took slot beats in the two cycles before, a held beat is not taken, an advance is done only while requested,
  // a clear pass is taken only while offered, and a fence that may go sees no
  // more pipeline traffic of its warp, which is blocked
  logic [1:0] slot_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_taken_r <= '0;
    end else begin
      slot_taken_r <= {slot_taken_r[0], slot_valid && i_slot_ready};
    end
  end

  always_comb begin
    if (check) begin
      assume (!i_err_rsp_valid || i_err_rsp.err);
      assume (i_slot_ready || (slot_taken_r == 2'b11));
      assume (!(beat_hold && i_beat_take));
      assume (!i_sys_acq_done || sys_acq_req);
      assume (!i_clear_take || clear_valid);
      for (int unsigned warp = 0; warp < N_WARP; warp++) begin
        if (pend_fence_r[warp] && (go[warp] || go_r[warp])) begin
          assume (!(i_p1_busy && (32'(i_p1_warp) == warp)));
          assume (!(i_wait_busy && (32'(i_wait_warp) == warp)));
          assume (!((i_load_queued || i_load_merged) && (32'(i_load_warp) == warp)));
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (check) begin
      for (int unsigned warp = 0; warp < N_WARP; warp++) begin
        // A release completes only once its older stores are acknowledged
        assert (!done[warp] || (older_total[warp] == '0));
        // and then within BOUND cycles
        if (CHECK_BOUND) begin
          assert (!go_r[warp] || (32'(wait_r[warp]) <= BOUND));
        end
        // Counters are exact, so they neither overflow nor underflow
        for (int unsigned epoch = 0; epoch < 2; epoch++) begin
          assert (NET_W'(u_scope.count_r[warp][epoch])
                  == older_r[warp][epoch] + younger_r[warp][epoch]);
        end
      end
      // A released store is offered only once its older stores are acknowledged
      p_release_offer : assert (!(out_valid && out_release && (out_req.hdr.op != OP_LOAD))
                                || (older_total[warp_idx(out_req.hdr.warp)] == '0));
      // At most one pending release a warp
      p_one_release : assert (!rel_accept || !pend_r[warp_idx(i_req.hdr.warp)]
                              || done[warp_idx(i_req.hdr.warp)]);
    end
  end

  // Fairness of the three picks: while a warp's fence is ready, its parked
  // access is ready or its fence waits for the generation advance, every other
  // warp is served at most once before it. A fence that waits for the advance
  // also lets at most one advance for a held beat go before each fence
  // advance, its own included.
  localparam int unsigned PASS_W = $clog2(N_WARP + 1);
  localparam int unsigned BEAT_PASS_W = $clog2(N_WARP + 2);

  logic                   sys_start;
  logic                   sys_beat_start;
  logic [     PASS_W-1:0] fence_passed_r[N_WARP];
  logic [     PASS_W-1:0] park_passed_r [N_WARP];
  logic [     PASS_W-1:0] sys_passed_r  [N_WARP];
  logic [BEAT_PASS_W-1:0] beat_passed_r [N_WARP];

  // An advance starts from the idle state, encoded as zero
  assign sys_start = (u_scope.sys_state_r == '0) && !u_scope.sys_beat_turn
                     && (u_scope.sys_want != '0);
  assign sys_beat_start = (u_scope.sys_state_r == '0) && u_scope.sys_beat_turn;

  always_ff @(posedge i_clk) begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      if (!i_rst_n || !u_scope.fence_ready[warp]
          || (u_scope.fence_fire && (32'(u_scope.fence_pick) == warp))) begin
        fence_passed_r[warp] <= '0;
      end else if (u_scope.fence_fire && (fence_passed_r[warp] != '1)) begin
        fence_passed_r[warp] <= fence_passed_r[warp] + 1'b1;
      end
      if (!i_rst_n || !u_scope.park_ready[warp]
          || (u_scope.u_park.start && (32'(u_scope.u_park.pick) == warp))) begin
        park_passed_r[warp] <= '0;
      end else if (u_scope.u_park.start && (park_passed_r[warp] != '1)) begin
        park_passed_r[warp] <= park_passed_r[warp] + 1'b1;
      end
      if (!i_rst_n || !u_scope.sys_want[warp]
          || (sys_start && (32'(u_scope.sys_pick) == warp))) begin
        sys_passed_r[warp] <= '0;
      end else if (sys_start && (sys_passed_r[warp] != '1)) begin
        sys_passed_r[warp] <= sys_passed_r[warp] + 1'b1;
      end
      if (!i_rst_n || !u_scope.sys_want[warp]
          || (sys_start && (32'(u_scope.sys_pick) == warp))) begin
        beat_passed_r[warp] <= '0;
      end else if (sys_beat_start && (beat_passed_r[warp] != '1)) begin
        beat_passed_r[warp] <= beat_passed_r[warp] + 1'b1;
      end
    end
  end

  always_comb begin
    if (check && CHECK_FAIR) begin
      for (int unsigned warp = 0; warp < N_WARP; warp++) begin
        assert (32'(fence_passed_r[warp]) < N_WARP);
        assert (32'(park_passed_r[warp]) < N_WARP);
        assert (32'(sys_passed_r[warp]) < N_WARP);
        assert (32'(beat_passed_r[warp]) <= N_WARP);
      end
    end
  end

  // Invariants of the engine's epochs against the reference counts, which
  // make the safety properties inductive. Younger stores count in the
  // current epoch, older ones in the other, and a release waits on the
  // epoch it flipped away from.
  always_comb begin
    if (check) begin
      for (int unsigned warp = 0; warp < N_WARP; warp++) begin
        assert (younger_r[warp][!u_scope.epoch_r[warp]] == '0);
        assert (older_r[warp][u_scope.epoch_r[warp]] == '0);
        assert (pend_r[warp] || (older_total[warp] == '0));
        if (pend_r[warp] && pend_fence_r[warp]) begin
          assert ((u_scope.fence_valid_r[warp] && u_scope.fence_release_r[warp]
                             && (u_scope.fence_epoch_r[warp] != u_scope.epoch_r[warp]))
                            || (u_scope.fence_rsp_valid_r && (32'(u_scope.fence_rsp_r.warp) == warp)));
          assert (!u_scope.parked[warp]);
        end
        if (pend_r[warp] && !pend_fence_r[warp]) begin
          assert (u_scope.parked[warp]
                             && (u_scope.park_epoch_r[warp] != u_scope.epoch_r[warp]));
          assert (!u_scope.fence_valid_r[warp] || !u_scope.fence_release_r[warp]);
        end
        if (!pend_r[warp]) begin
          assert (!u_scope.fence_valid_r[warp] || !u_scope.fence_release_r[warp]);
          assert (!u_scope.parked[warp]);
        end
      end
    end
  end

  // Reachability: releases that waited for an older acknowledgment, a parked
  // one while younger stores of its warp are in flight, and an express pick
  // ahead of the fence the round robin would have answered
  logic [N_WARP-1:0] waited_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      if (!i_rst_n) begin
        waited_r[warp] <= 1'b0;
      end else if (rel_accept && (32'(i_req.hdr.warp) == warp)) begin
        waited_r[warp] <= (older_total[warp] != '0) || (younger_r[warp][0] != '0)
                          || (younger_r[warp][1] != '0);
      end
    end
  end

  always_comb begin
    if (check) begin
      c_fence_after_acks : cover (done[0] && pend_fence_r[0] && waited_r[0]);
      c_park_after_acks : cover (done[1] && !pend_fence_r[1] && waited_r[1]
                                 && ((younger_r[1][0] != '0) || (younger_r[1][1] != '0)));
      c_express_ahead : cover (u_scope.express_hit && u_scope.fence_fire
                               && (u_scope.rr_pick != u_scope.express_warp_r));
    end
  end

endmodule
