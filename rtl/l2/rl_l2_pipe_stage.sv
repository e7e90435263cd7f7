// Stage registers and tag array of the L2 pipeline. We hold the
// initialization walk, the P1 to P6 registers with the P2 copies of the tag
// compare, the pseudo-LRU bits, the tag array and the window kind,
// generation and installed flag of every MSHR, and derive from them the
// replay queue's updates and the bank's fill, atomic and window signals.
module rl_l2_pipe_stage
  import rl_pkg::*;
  import rl_l2_pipe_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic                       o_init_done,
    // P0 issue, its tag row, and the P1 compares
    input  l2_issue_t                  i_issue,
    output logic       [TAG_ROW_W-1:0] o_tag_row,
    input  l2_way_t                    i_p1_ways           [L2_WAYS],
    input  logic       [  L2_WAYS-1:0] i_p1_tag_match,
    input  logic       [  N_OLDER-1:0] i_p1_same_set,
    input  logic       [  N_OLDER-1:0] i_p1_same_line,
    input  logic                       i_p1_window,
    input  logic                       i_p1_cam_hit,
    // Stage registers
    output l2_issue_t                  o_p1,
    output l2_issue_t                  o_p2,
    output l2_way_t                    o_p2_ways           [L2_WAYS],
    output logic       [  L2_WAYS-1:0] o_p2_tag_match,
    output logic       [   PLRU_W-1:0] o_p2_lru,
    output logic                       o_p2_cam_hit,
    output logic       [  N_OLDER-1:0] o_p2_same_set,
    output logic       [  N_OLDER-1:0] o_p2_same_line,
    output logic                       o_p2_window,
    input  l2_pass_t                   i_decide,
    output l2_pass_t                   o_p3,
    output l2_pass_t                   o_p4,
    output l2_pass_t                   o_p5,
    input  l2_way_t                    i_p4_state,
    output l2_way_t                    o_p5_state,
    output l2_tag_wr_t                 o_p6,
    // Replay queue and payload buffer
    output logic                       o_rq_p1_valid,
    output logic                       o_rq_upd_valid,
    output logic                       o_rq_upd_new,
    output logic                       o_rq_upd_done,
    output logic                       o_fill_installed,
    output logic                       o_pl_free_valid,
    // MSHR file
    output logic       [  LADDR_W-1:0] o_lookup_laddr,
    input  logic                       i_lookup_mshr_hit,
    input  logic       [L2_MSHR_W-1:0] i_lookup_mshr_idx,
    output logic                       o_mshr_installed,
    output logic                       o_lookup_mshr_window,
    output logic       [ L2_GEN_W-1:0] o_lookup_mshr_gen,
    input  logic       [L2_MSHR_W-1:0] i_mshr_free_idx,
    input  logic                       i_alloc_valid,
    input  logic       [ N_SECTOR-1:0] i_alloc_sectors,
    input  logic                       i_alloc_window,
    input  logic       [ L2_GEN_W-1:0] i_alloc_gen,
    input  logic                       i_mshr_release,
    // Only the checks read the fill offer
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       i_fill_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       o_fill_ready,
    output logic                       o_fill_done_valid,
    output logic       [L2_MSHR_W-1:0] o_fill_done_idx,
    // Window passes of the bank, and atomics performed
    input  logic                       i_mshr_window_busy,
    input  logic                       i_wt_busy,
    output logic                       o_window_busy,
    output logic                       o_atomic_done
);

  // Initialization walk
  logic                       init_done_r;
  logic       [ L2_SET_W-1:0] init_set_r;

  // P1
  l2_issue_t                  p1_r;
  logic       [TAG_ROW_W-1:0] tag_rdata;

  // P2
  l2_issue_t                  p2_r;
  l2_way_t                    p2_ways_r        [ L2_WAYS];
  logic       [  L2_WAYS-1:0] p2_tag_match_r;
  logic       [   PLRU_W-1:0] p2_lru_r;
  logic                       p2_cam_hit_r;
  logic       [  N_OLDER-1:0] p2_same_set_r;
  logic       [  N_OLDER-1:0] p2_same_line_r;
  logic                       p2_window_r;

  // P3 to P6
  l2_pass_t                   p3_r;
  l2_pass_t                   p4_r;
  l2_pass_t                   p5_r;
  l2_way_t                    p5_state_r;
  l2_tag_wr_t                 p6_r;

  // Tag array write port
  logic                       tag_we;
  logic       [ L2_SET_W-1:0] tag_waddr;
  logic       [TAG_ROW_W-1:0] tag_wdata;
  logic       [TAG_ROW_W-1:0] tag_wmask;
  logic       [  L2_WAYS-1:0] p4_ways;

  // LRU
  logic       [   PLRU_W-1:0] lru_r            [ L2_SETS];

  // MSHRs whose fill is installed but which still hold their way
  logic       [ L2_MSHRS-1:0] installed_r;
  logic                       fill_installed;

  // Window kind and generation of every MSHR, from its allocation
  logic       [ L2_MSHRS-1:0] mshr_window_r;
  logic       [ L2_GEN_W-1:0] mshr_gen_r       [L2_MSHRS];

  // Window passes between P3 and P5
  logic                       pipe_window_busy;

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

  // Replay queue: the pass in P1 and the outcome at P3
  assign o_rq_p1_valid = p1_r.valid && p1_r.queued && !p1_r.qerr;
  assign o_rq_upd_done  = !((p3_r.act == ACT_REPLAY) || (p3_r.act == ACT_MISS)
                            || (p3_r.act == ACT_MERGE));
  assign o_rq_upd_valid = p3_r.valid && (p3_r.act != ACT_FILL) && (p3_r.queued || !o_rq_upd_done);
  assign o_rq_upd_new = !p3_r.queued;

  // Stage registers of P1 and P2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r <= '0;
    end else begin
      p1_r <= i_issue;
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
    p2_ways_r      <= i_p1_ways;
    p2_tag_match_r <= i_p1_tag_match;
    p2_lru_r       <= lru_r[l2_set_of(p1_r.desc.hdr.laddr)];
    p2_cam_hit_r   <= i_p1_cam_hit;
    p2_same_set_r  <= i_p1_same_set;
    p2_same_line_r <= i_p1_same_line;
    p2_window_r    <= i_p1_window;
  end

  assign o_p1                 = p1_r;
  assign o_p2                 = p2_r;
  assign o_p2_ways            = p2_ways_r;
  assign o_p2_tag_match       = p2_tag_match_r;
  assign o_p2_lru             = p2_lru_r;
  assign o_p2_cam_hit         = p2_cam_hit_r;
  assign o_p2_same_set        = p2_same_set_r;
  assign o_p2_same_line       = p2_same_line_r;
  assign o_p2_window          = p2_window_r;

  // P2 lookups in the MSHR tables
  assign o_lookup_laddr       = p2_r.desc.hdr.laddr;
  assign o_mshr_installed     = i_lookup_mshr_hit && installed_r[i_lookup_mshr_idx];
  assign o_lookup_mshr_window = mshr_window_r[i_lookup_mshr_idx];
  assign o_lookup_mshr_gen    = mshr_gen_r[i_lookup_mshr_idx];

  // P3 to P6
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_r <= '0;
      p4_r <= '0;
      p5_r <= '0;
      p6_r <= '0;
    end else begin
      p3_r       <= i_decide;
      p4_r       <= p3_r;
      p5_r       <= p4_r;
      p6_r.valid <= p5_r.valid && p5_r.tw_valid;
      p6_r.set   <= l2_set_of(p5_r.desc.hdr.laddr);
      p6_r.ways  <= tw_ways_of(p5_r);
      p6_r.state <= p5_state_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p5_state_r <= i_p4_state;
  end

  assign o_p3       = p3_r;
  assign o_p4       = p4_r;
  assign o_p5       = p5_r;
  assign o_p5_state = p5_state_r;
  assign o_p6       = p6_r;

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
    tag_wdata = init_done_r ? {L2_WAYS{i_p4_state}} : '0;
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
      .i_re   (i_issue.valid),
      .i_raddr(l2_set_of(i_issue.desc.hdr.laddr)),
      .o_rdata(tag_rdata),
      .i_we   (tag_we),
      .i_waddr(tag_waddr),
      .i_wdata(tag_wdata),
      .i_wmask(tag_wmask)
  );

  assign o_tag_row = tag_rdata;

  // Payload line freed once a store or atomic has taken it at P4
  assign o_pl_free_valid = p4_r.valid
                           && ((p4_r.act == ACT_STORE) || (p4_r.act == ACT_ATOMIC)
                               || (p4_r.act == ACT_RSP_ERR))
                           && ((p4_r.desc.hdr.op == OP_STORE) || (p4_r.desc.hdr.op == OP_ATOMIC));

  // Window passes decided and not yet handed to the MSHR file or the
  // write-through unit, and those that the two still hold
  assign pipe_window_busy = window_pass(p3_r) || window_pass(p4_r) || window_pass(p5_r);
  assign o_window_busy = pipe_window_busy || i_mshr_window_busy || i_wt_busy;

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
  assign o_fill_installed  = fill_installed;
  assign o_fill_done_valid = i_mshr_release;
  assign o_fill_done_idx   = i_lookup_mshr_idx;

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid && (i_alloc_sectors != '0)) begin
      mshr_window_r[i_mshr_free_idx] <= i_alloc_window;
      mshr_gen_r[i_mshr_free_idx]    <= i_alloc_gen;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      installed_r <= '0;
    end else begin
      if (fill_installed) begin
        installed_r[p5_r.mshr] <= 1'b1;
      end
      if (i_mshr_release) begin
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
  else $error("rl_l2_pipe_stage: fill installed twice for one MSHR");

  a_release_after_install :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_done_valid |-> installed_r[o_fill_done_idx])
  else $error("rl_l2_pipe_stage: MSHR released before its fill was installed");

  a_fill_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fill_ready |-> i_fill_valid)
  else $error("rl_l2_pipe_stage: fill pass without its fill at P4");

  a_fill_no_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_r.valid && p2_r.fill |-> !(p3_r.valid && p2_same_line_r[OLD_P3] && (p3_r.act == ACT_STORE)))
  else $error("rl_l2_pipe_stage: store ahead of a fill to its line");

  a_fill_no_atomic_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_r.valid && p2_r.fill |-> (fill_atomic_ahead == '0))
  else $error("rl_l2_pipe_stage: atomic ahead of a fill to its line");
`endif

endmodule
