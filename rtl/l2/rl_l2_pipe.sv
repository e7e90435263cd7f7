// Tag pipeline of one L2 bank. P0 picks a fill, a replay or a crossbar
// request and reserves its response beats and array slots, P1 reads tags and
// compares them, and P2 applies the state written by older passes, checks
// hazards and the MSHR file and decides. P3 to P5 live in rl_l2_pipe_data; we
// write tag state at P4, once a store's byte-valid row is known.
module rl_l2_pipe
  import rl_pkg::*;
  import rl_l2_pipe_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    output logic                        o_init_done,
    // Crossbar
    input  logic                        i_req_valid,
    input  xreq_t                       i_req,
    output logic                        o_req_ready,
    output logic        [     N_CU-1:0] o_rsp_room,
    output logic                        o_rsp_valid,
    output xrsp_t                       o_rsp,
    input  logic        [     N_CU-1:0] i_rsp_credit,
    output logic                        o_atomic_done,
    // MSHR file
    output logic        [  LADDR_W-1:0] o_lookup_laddr,
    input  logic                        i_lookup_mshr_hit,
    input  logic        [L2_MSHR_W-1:0] i_lookup_mshr_idx,
    input  logic        [ N_SECTOR-1:0] i_lookup_mshr_sectors,
    input  logic                        i_lookup_mshr_merge_ok,
    input  logic                        i_lookup_wb_hit,
    input  logic        [  L2_WB_W-1:0] i_lookup_wb_idx,
    input  logic        [  L2_WAYS-1:0] i_lookup_held_ways,
    input  logic                        i_mshr_free,
    input  logic        [L2_MSHR_W-1:0] i_mshr_free_idx,
    input  logic                        i_wb_free,
    input  logic        [  L2_WB_W-1:0] i_wb_free_idx,
    output logic                        o_alloc_valid,
    output l2_alloc_t                   o_alloc,
    output logic                        o_merge_valid,
    output logic        [L2_MSHR_W-1:0] o_merge_idx,
    output logic        [ N_SECTOR-1:0] o_merge_sectors,
    output logic                        o_wb_data_valid,
    output l2_wb_data_t                 o_wb_data,
    input  logic                        i_fill_valid,
    // Window and generation of a fill belong to the system-scope unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  l2_fill_t                    i_fill,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_fill_ready,
    output logic                        o_fill_done_valid,
    output logic        [L2_MSHR_W-1:0] o_fill_done_idx,
    input  logic                        i_wb_release_valid,
    input  logic        [  L2_WB_W-1:0] i_wb_release_idx
);

  // Stage flags, from the oldest stage checked to the youngest
  localparam int unsigned N_OLDER = 4;
  localparam int unsigned OLD_P6 = 0;
  localparam int unsigned OLD_P5 = 1;
  localparam int unsigned OLD_P4 = 2;
  localparam int unsigned OLD_P3 = 3;

  // Initialization walk
  logic                          init_done_r;
  logic       [    L2_SET_W-1:0] init_set_r;

  // Credits toward each tile's response queue
  logic       [  XRSP_CNT_W-1:0] credit_r       [   N_CU];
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
  logic                          fill_busy;
  l2_resv_t                      fill_resv;
  l2_resv_t                      in_resv;
  logic                          in_chain;
  logic       [    N_SECTOR-1:0] busy_cols;
  logic                          busy_bv;
  logic                          busy_rsp;
  logic                          fill_go;
  logic                          replay_go;
  logic                          input_go;
  l2_issue_t                     issue;

  // P1
  l2_issue_t                     p1_r;
  logic       [   TAG_ROW_W-1:0] tag_rdata;
  l2_way_t                       p1_ways        [L2_WAYS];
  logic       [     L2_WAYS-1:0] p1_tag_match;
  logic       [     N_OLDER-1:0] p1_same_set;
  logic       [     N_OLDER-1:0] p1_same_line;

  // P2
  l2_issue_t                     p2_r;
  l2_way_t                       p2_ways_r      [L2_WAYS];
  logic       [     L2_WAYS-1:0] p2_tag_match_r;
  logic       [      PLRU_W-1:0] p2_lru_r;
  logic                          p2_cam_hit_r;
  logic       [     N_OLDER-1:0] p2_same_set_r;
  logic       [     N_OLDER-1:0] p2_same_line_r;
  l2_way_t                       p2_ways        [L2_WAYS];
  logic       [     L2_WAYS-1:0] p2_tag_match;
  logic       [      PLRU_W-1:0] p2_lru;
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

  // LRU
  logic       [      PLRU_W-1:0] lru_r          [L2_SETS];

  // MSHRs whose fill is installed but which still hold their way
  logic       [    L2_MSHRS-1:0] installed_r;
  logic                          fill_installed;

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

  // Response credits
  always_comb begin
    for (int unsigned cu = 0; cu < N_CU; cu++) begin
      credit_one[cu] = credit_r[cu] >= XRSP_CNT_W'(1);
      credit_two[cu] = credit_r[cu] >= XRSP_CNT_W'(2);
    end
  end

  assign o_rsp_room = credit_two;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned cu = 0; cu < N_CU; cu++) begin
        credit_r[cu] <= XRSP_CNT_W'(XRSP_DEPTH);
      end
    end else begin
      for (int unsigned cu = 0; cu < N_CU; cu++) begin
        logic [XRSP_CNT_W-1:0] taken;
        logic [XRSP_CNT_W-1:0] given;
        taken = '0;
        given = XRSP_CNT_W'(i_rsp_credit[cu]);
        if (issue.valid && !issue.fill && (issue.desc.src == CU_W'(cu))) begin
          taken = XRSP_CNT_W'(issue.resv.beats);
        end
        if (p3_r.valid && (p3_r.act != ACT_FILL) && (p3_r.desc.src == CU_W'(cu))) begin
          given = given + XRSP_CNT_W'(p3_r.credit_ret);
        end
        credit_r[cu] <= credit_r[cu] - taken + given;
      end
    end
  end

  // P0: fills, then replays, then crossbar requests
  always_comb begin
    fill_resv         = '0;
    fill_resv.rd_cols = i_fill.sectors;
    fill_resv.rd_bv   = 1'b1;
    fill_resv.wr_cols = i_fill.sectors;
    fill_resv.writer  = 1'b1;
    in_resv           = resv_of(in_desc.hdr.op, in_desc.hdr.sectors, 1'b0);
    if (in_chain) begin
      in_resv.rd_cols = '0;
    end
  end

  // An atomic right behind one on the same word will take its old value from
  // the ALU register, so it reserves no read and can follow the write of the
  // atomic two ahead. If the one ahead does not complete, P2 replays this one.
  assign in_chain = p1_r.valid && !p1_r.fill && !p1_r.qerr
                    && (p1_r.desc.hdr.laddr == in_desc.hdr.laddr) && same_word(
      p1_r.desc, in_desc
  );

  // A P3 read may not meet the P5 write of the pass two ahead, and a first
  // response beat may not meet the second beat of the pass one ahead
  assign busy_cols = p2_r.valid ? p2_r.resv.wr_cols : '0;
  assign busy_bv = p2_r.valid && p2_r.resv.wr_bv;
  assign busy_rsp = p1_r.valid && (p1_r.resv.beats == 2'd2);

  function automatic logic slot_free(input logic [N_SECTOR-1:0] rd_cols, input logic rd_bv,
                                     input logic [1:0] beats, input logic [N_SECTOR-1:0] cols,
                                     input logic bv, input logic rsp);
    return ((rd_cols & cols) == '0) && !(rd_bv && bv) && !(rsp && (beats != '0));
  endfunction

  assign fill_busy = (p1_r.valid && p1_r.fill) || (p2_r.valid && p2_r.fill)
                     || (p3_r.valid && (p3_r.act == ACT_FILL))
                     || (p4_r.valid && (p4_r.act == ACT_FILL));

  always_comb begin
    logic in_credit;
    in_credit = (in_resv.beats == 2'd2) ? credit_two[in_desc.src] : credit_one[in_desc.src];
    fill_go = init_done_r && i_fill_valid && !fill_busy && slot_free(
        fill_resv.rd_cols, fill_resv.rd_bv, fill_resv.beats, busy_cols, busy_bv, busy_rsp);
    replay_go = init_done_r && !fill_go && rq_pick_valid;
    input_go = init_done_r && !fill_go && !replay_go && in_valid && in_credit &&
        slot_free(in_resv.rd_cols, in_resv.rd_bv, in_resv.beats, busy_cols, busy_bv, busy_rsp);
  end

  assign rq_take = replay_go;
  assign in_take = input_go;

  always_comb begin
    issue       = '0;
    issue.valid = fill_go || replay_go || input_go;
    if (fill_go) begin
      issue.fill             = 1'b1;
      issue.desc.hdr.op      = OP_LOAD;
      issue.desc.hdr.laddr   = i_fill.laddr;
      issue.desc.hdr.sectors = i_fill.sectors;
      issue.mshr             = i_fill.mshr;
      issue.fill_way         = i_fill.way;
      issue.fill_sectors     = i_fill.sectors;
      issue.fill_err         = i_fill.err;
      issue.resv             = fill_resv;
    end else if (replay_go) begin
      issue.queued = 1'b1;
      issue.qidx   = rq_pick_idx;
      issue.qerr   = rq_pick_err;
      issue.desc   = rq_pick_desc;
      issue.follow = rq_pick_follow;
      issue.resv   = resv_of(rq_pick_desc.hdr.op, rq_pick_desc.hdr.sectors, rq_pick_err);
      if (rq_pick_follow) begin
        issue.resv.rd_cols = '0;
      end
    end else begin
      issue.desc = in_desc;
      issue.resv = in_resv;
    end
  end

  // P1: tag read and compare
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r <= '0;
    end else begin
      p1_r <= issue;
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      p1_ways[way]      = tag_rdata[way*WAY_STATE_W+:WAY_STATE_W];
      p1_tag_match[way] = p1_ways[way].tag == l2_tag_of(p1_r.desc.hdr.laddr);
    end
  end

  // Which older passes share the set or the line when this one reaches P2
  always_comb begin
    logic [LADDR_W-1:0] laddr;
    logic [LADDR_W-1:0] older [N_OLDER];
    laddr         = p1_r.desc.hdr.laddr;
    older[OLD_P6] = p5_r.desc.hdr.laddr;
    older[OLD_P5] = p4_r.desc.hdr.laddr;
    older[OLD_P4] = p3_r.desc.hdr.laddr;
    older[OLD_P3] = p2_r.desc.hdr.laddr;
    for (int unsigned stage = 0; stage < N_OLDER; stage++) begin
      p1_same_set[stage]  = l2_set_of(older[stage]) == l2_set_of(laddr);
      p1_same_line[stage] = older[stage] == laddr;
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
  end

  // P2: state written by older passes since the tag read
  always_comb begin
    l2_tag_wr_t rec[N_OLDER];
    rec[OLD_P6]       = p6_r;
    rec[OLD_P5].valid = p5_r.valid && p5_r.tw_valid;
    rec[OLD_P5].set   = l2_set_of(p5_r.desc.hdr.laddr);
    rec[OLD_P5].way   = p5_r.way;
    rec[OLD_P5].state = p5_state_r;
    rec[OLD_P4].valid = p4_r.valid && p4_r.tw_valid;
    rec[OLD_P4].set   = l2_set_of(p4_r.desc.hdr.laddr);
    rec[OLD_P4].way   = p4_r.way;
    rec[OLD_P4].state = p4_r.tw_state;
    rec[OLD_P3].valid = p3_r.valid && p3_r.tw_valid;
    rec[OLD_P3].set   = l2_set_of(p3_r.desc.hdr.laddr);
    rec[OLD_P3].way   = p3_r.way;
    rec[OLD_P3].state = p3_r.tw_state;
    p2_ways           = p2_ways_r;
    p2_tag_match      = p2_tag_match_r;
    for (int unsigned stage = 0; stage < N_OLDER; stage++) begin
      if (rec[stage].valid && p2_same_set_r[stage]) begin
        p2_ways[rec[stage].way]      = rec[stage].state;
        p2_tag_match[rec[stage].way] = p2_same_line_r[stage];
      end
    end
    p2_lru = p2_lru_r;
    if (p4_r.valid && p4_r.lru_touch && p2_same_set_r[OLD_P4]) begin
      p2_lru = plru_touch(p2_lru, p4_r.way);
    end
    if (p3_r.valid && p3_r.lru_touch && p2_same_set_r[OLD_P3]) begin
      p2_lru = plru_touch(p2_lru, p3_r.way);
    end
  end

  // P2: decide
  always_comb begin
    l2_pass_t                older                [3];
    logic     [         2:0] older_line;
    logic     [         2:0] older_set;
    logic     [ LADDR_W-1:0] laddr;
    logic     [N_SECTOR-1:0] sectors;
    logic                    is_load;
    logic                    is_store;
    logic                    is_atomic;
    logic     [         2:0] chain;
    logic     [         2:0] exempt;
    logic                    forward;
    logic     [ L2_WAYS-1:0] any_valid;
    logic     [ L2_WAYS-1:0] any_dirty;
    logic     [ L2_WAYS-1:0] present_vec;
    logic                    present;
    logic     [L2_WAY_W-1:0] hit_way;
    l2_way_t                 hit_state;
    logic     [N_SECTOR-1:0] missing;
    logic     [N_SECTOR-1:0] merge_sectors;
    logic                    conflict;
    logic                    line_wait;
    logic     [ L2_WAYS-1:0] in_use;
    logic     [ L2_WAYS-1:0] cand;
    logic     [ L2_WAYS-1:0] clean_cand;
    logic     [ L2_WAYS-1:0] pick_from;
    logic     [L2_WAY_W-1:0] victim;
    logic     [ LADDR_W-1:0] victim_laddr;
    logic     [N_SECTOR-1:0] victim_full;
    logic     [N_SECTOR-1:0] victim_dirty_sectors;
    logic                    victim_dirty;
    logic                    victim_read_clash;
    l2_way_t                 new_line;
    logic     [N_SECTOR-1:0] ok;

    older[0]   = p3_r;
    older[1]   = p4_r;
    older[2]   = p5_r;
    older_line = {p2_same_line_r[OLD_P5], p2_same_line_r[OLD_P4], p2_same_line_r[OLD_P3]};
    older_set  = {p2_same_set_r[OLD_P5], p2_same_set_r[OLD_P4], p2_same_set_r[OLD_P3]};

    laddr    = p2_r.desc.hdr.laddr;
    sectors  = p2_r.desc.hdr.sectors;
    is_load   = p2_r.desc.hdr.op == OP_LOAD;
    is_store  = p2_r.desc.hdr.op == OP_STORE;
    is_atomic = p2_r.desc.hdr.op == OP_ATOMIC;

    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      any_valid[way] = p2_ways[way].valid != '0;
      any_dirty[way] = p2_ways[way].dirty != '0;
    end
    present_vec   = p2_tag_match & any_valid;
    present       = present_vec != '0;
    hit_way       = first_way(present_vec);
    hit_state     = p2_ways[hit_way];
    missing       = present ? (sectors & ~hit_state.full) : sectors;
    merge_sectors = missing & ~i_lookup_mshr_sectors;

    // Atomics on our word ahead of us. The one in P3 hands its result over
    // at P4. One in P4 is harmless only behind that hand-over, since our P3
    // read would miss its write, and one in P5 has written by our P3 read.
    for (int unsigned stage = 0; stage < 3; stage++) begin
      chain[stage] = older[stage].valid && older_line[stage] && (older[stage].act == ACT_ATOMIC)
                     && same_word(older[stage].desc, p2_r.desc);
    end
    forward   = chain[0];
    exempt[0] = chain[0];
    exempt[1] = chain[1] && chain[0];
    exempt[2] = chain[2];

    // A queued pass is not held up by a pass ahead of it that replayed and
    // sits behind it in its line's chain: a new request, which joined the
    // chain tail, or a follower in P4 or P5 (in P3 it may be our own
    // predecessor). Otherwise a head and its follower that both replay once
    // keep replaying, the head meeting the failed follower in P5 every time.
    for (int unsigned stage = 0; stage < 3; stage++) begin
      if (p2_r.queued && (older[stage].act == ACT_REPLAY)
          && (!older[stage].queued || (older[stage].follow && (stage != 0)))) begin
        exempt[stage] = 1'b1;
      end
    end

    // Same-line passes ahead of us, and lines they are evicting
    conflict = 1'b0;
    in_use   = '0;
    for (int unsigned stage = 0; stage < 3; stage++) begin
      if (older[stage].valid && older_line[stage] && !exempt[stage]
          && (older[stage].writer || p2_r.resv.writer)) begin
        conflict = 1'b1;
      end
      if (older[stage].valid && older[stage].evict && (older[stage].victim_laddr == laddr)) begin
        conflict = 1'b1;
      end
      if (older[stage].valid && older[stage].access && older_set[stage]) begin
        in_use[older[stage].way] = 1'b1;
      end
    end
    line_wait  = conflict || (!p2_r.queued && p2_cam_hit_r) || i_lookup_wb_hit;

    // Victim: an invalid way, else pseudo-LRU among free ways. Stores avoid
    // dirty ways while they can, because a dirty victim costs a write-back.
    cand       = ~(in_use | i_lookup_held_ways);
    clean_cand = cand & ~any_dirty;
    pick_from  = (is_store && (clean_cand != '0)) ? clean_cand : cand;
    if ((cand & ~any_valid) != '0) begin
      victim = first_way(cand & ~any_valid);
    end else begin
      victim = plru_pick(p2_lru, pick_from);
    end
    victim_laddr         = laddr_of(BANK_W'(BANK), l2_set_of(laddr), p2_ways[victim].tag);
    victim_full          = p2_ways[victim].full;
    victim_dirty_sectors = p2_ways[victim].dirty;
    victim_dirty         = victim_dirty_sectors != '0;
    victim_read_clash    = p4_r.valid && ((p4_r.wr_cols != '0) || p4_r.wr_bv);

    new_line             = '0;
    new_line.tag         = l2_tag_of(laddr);
    ok                   = p2_r.fill_sectors & ~p2_r.fill_err;

    decide               = '0;
    decide.valid         = p2_r.valid;
    decide.desc          = p2_r.desc;
    decide.queued        = p2_r.queued;
    decide.qidx          = p2_r.qidx;
    decide.follow        = p2_r.follow;
    decide.writer        = p2_r.resv.writer;
    decide.credit_ret    = p2_r.resv.beats;
    decide.mshr          = p2_r.mshr;

    o_alloc_valid        = 1'b0;
    o_alloc              = '0;
    o_alloc.laddr        = laddr;
    o_merge_valid        = 1'b0;
    o_merge_idx          = i_lookup_mshr_idx;
    o_merge_sectors      = merge_sectors;

    if (!p2_r.valid) begin
      decide.act = ACT_NONE;
    end else if (p2_r.fill) begin
      // Fetched sectors without an error become full
      decide.act            = ACT_FILL;
      decide.way            = p2_r.fill_way;
      decide.access         = 1'b1;
      decide.rd_cols        = ok;
      decide.rd_bv          = ok != '0;
      decide.wr_cols        = ok;
      decide.base_valid     = p2_ways[p2_r.fill_way].valid;
      decide.base_full      = p2_ways[p2_r.fill_way].full;
      decide.tw_valid       = 1'b1;
      decide.tw_state       = p2_ways[p2_r.fill_way];
      decide.tw_state.tag   = l2_tag_of(laddr);
      decide.tw_state.valid = p2_ways[p2_r.fill_way].valid | ok;
      decide.tw_state.full  = p2_ways[p2_r.fill_way].full | ok;
      decide.fill_err       = p2_r.fill_err;
    end else if (p2_r.qerr || !(is_load || is_store || is_atomic)) begin
      // Read error on a sector we waited for
      decide.act   = ACT_RSP_ERR;
      decide.beats = 2'd1;
    end else if (conflict || (!p2_r.queued && p2_cam_hit_r)) begin
      decide.act       = ACT_REPLAY;
      decide.wait_kind = WAIT_NONE;
    end else if (i_lookup_wb_hit) begin
      decide.act       = ACT_REPLAY;
      decide.wait_kind = WAIT_WB;
      decide.wait_idx  = WAIT_IDX_W'(i_lookup_wb_idx);
    end else if (i_lookup_mshr_hit && !mshr_installed) begin
      decide.wait_kind = WAIT_MSHR;
      decide.wait_idx  = WAIT_IDX_W'(i_lookup_mshr_idx);
      if ((is_load || is_atomic) && i_lookup_mshr_merge_ok && (merge_sectors != '0)) begin
        decide.act    = ACT_MERGE;
        o_merge_valid = 1'b1;
      end else begin
        decide.act = ACT_REPLAY;
      end
    end else if (present && is_atomic && (missing == '0)) begin
      // Atomic on a full sector, read at P3 unless its old word is forwarded
      decide.act            = ACT_ATOMIC;
      decide.way            = hit_way;
      decide.access         = 1'b1;
      decide.lru_touch      = 1'b1;
      decide.beats          = 2'd1;
      decide.forward        = forward;
      decide.rd_cols        = forward ? '0 : sectors;
      decide.wr_cols        = sectors;
      decide.tw_valid       = 1'b1;
      decide.tw_state       = hit_state;
      decide.tw_state.dirty = hit_state.dirty | sectors;
    end else if (present && (is_store || (missing == '0))) begin
      // Hit: loads read their sectors, stores read, merge and write back
      decide.act       = is_load ? ACT_LOAD_HIT : ACT_STORE;
      decide.way       = hit_way;
      decide.access    = 1'b1;
      decide.lru_touch = 1'b1;
      decide.beats     = is_load ? p2_r.resv.beats : 2'd1;
      decide.rd_cols   = p2_r.resv.rd_cols;
      decide.rd_bv     = p2_r.resv.rd_bv;
      if (is_store) begin
        decide.wr_cols        = p2_r.resv.wr_cols;
        decide.wr_bv          = 1'b1;
        decide.base_valid     = hit_state.valid;
        decide.base_full      = hit_state.full;
        decide.tw_valid       = 1'b1;
        decide.tw_state       = hit_state;
        decide.tw_state.valid = hit_state.valid | sectors;
        decide.tw_state.dirty = hit_state.dirty | sectors;
      end
    end else if (present) begin
      // Load or atomic into a present line with sectors missing
      decide.wait_kind = WAIT_RESOURCE;
      if (!i_mshr_free) begin
        decide.act = ACT_REPLAY;
      end else begin
        decide.act       = ACT_MISS;
        decide.way       = hit_way;
        decide.lru_touch = 1'b1;
        decide.wait_kind = WAIT_MSHR;
        decide.wait_idx  = WAIT_IDX_W'(i_mshr_free_idx);
        o_alloc_valid    = 1'b1;
        o_alloc.way      = hit_way;
        o_alloc.sectors  = span_of(missing);
      end
    end else if (cand == '0) begin
      // No victim; ways in use by the passes ahead free up within cycles
      decide.act       = ACT_REPLAY;
      decide.wait_kind = ((in_use & ~i_lookup_held_ways) != '0) ? WAIT_NONE : WAIT_RESOURCE;
    end else if (is_store && !victim_dirty) begin
      // Store allocates without a fetch
      decide.act            = ACT_STORE;
      decide.way            = victim;
      decide.access         = 1'b1;
      decide.lru_touch      = 1'b1;
      decide.beats          = 2'd1;
      decide.rd_cols        = p2_r.resv.rd_cols;
      decide.rd_bv          = 1'b1;
      decide.wr_cols        = p2_r.resv.wr_cols;
      decide.wr_bv          = 1'b1;
      decide.tw_valid       = 1'b1;
      decide.tw_state       = new_line;
      decide.tw_state.valid = sectors;
      decide.tw_state.dirty = sectors;
    end else if ((!is_store && !i_mshr_free) || (victim_dirty && !i_wb_free)) begin
      decide.act       = ACT_REPLAY;
      decide.wait_kind = WAIT_RESOURCE;
    end else if (victim_dirty && victim_read_clash) begin
      decide.act       = ACT_REPLAY;
      decide.wait_kind = WAIT_NONE;
    end else if (is_store) begin
      // Store over a dirty victim: only a write-back entry is reserved, and
      // the victim leaves at P4 while the store bytes land in its way at P5
      decide.act            = ACT_STORE;
      decide.way            = victim;
      decide.access         = 1'b1;
      decide.lru_touch      = 1'b1;
      decide.beats          = 2'd1;
      decide.rd_cols        = '1;
      decide.rd_bv          = 1'b1;
      decide.wr_cols        = p2_r.resv.wr_cols;
      decide.wr_bv          = 1'b1;
      decide.tw_valid       = 1'b1;
      decide.tw_state       = new_line;
      decide.tw_state.valid = sectors;
      decide.tw_state.dirty = sectors;
      decide.evict          = 1'b1;
      decide.victim_laddr   = victim_laddr;
      decide.victim_full    = victim_full;
      decide.victim_dirty   = victim_dirty_sectors;
      decide.wb_idx         = i_wb_free_idx;
      o_alloc_valid         = 1'b1;
      o_alloc.way           = victim;
      o_alloc.wb            = 1'b1;
    end else begin
      // Load or atomic miss on a new line
      decide.act          = ACT_MISS;
      decide.way          = victim;
      decide.access       = 1'b1;
      decide.lru_touch    = 1'b1;
      decide.tw_valid     = 1'b1;
      decide.tw_state     = new_line;
      decide.wait_kind    = WAIT_MSHR;
      decide.wait_idx     = WAIT_IDX_W'(i_mshr_free_idx);
      decide.evict        = victim_dirty;
      decide.victim_laddr = victim_laddr;
      decide.victim_full  = victim_full;
      decide.victim_dirty = victim_dirty_sectors;
      decide.wb_idx       = i_wb_free_idx;
      if (victim_dirty) begin
        decide.rd_cols = '1;
        decide.rd_bv   = 1'b1;
      end
      o_alloc_valid   = 1'b1;
      o_alloc.way     = victim;
      o_alloc.sectors = span_of(sectors);
      o_alloc.wb      = victim_dirty;
    end

    decide.credit_ret = p2_r.resv.beats - decide.beats;

    // The first request past the line hazards releases an installed MSHR
    mshr_release = p2_r.valid && !p2_r.fill && mshr_installed
                   && ((decide.act == ACT_RSP_ERR) || !line_wait);
  end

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
      p6_r.way   <= p5_r.way;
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

  // Tag array: the walk clears every set, then P4 writes one way
  always_comb begin
    tag_we    = !init_done_r || (p4_r.valid && p4_r.tw_valid);
    tag_waddr = init_done_r ? l2_set_of(p4_r.desc.hdr.laddr) : init_set_r;
    tag_wdata = init_done_r ? {L2_WAYS{p4_state}} : '0;
    tag_wmask = '1;
    if (init_done_r) begin
      tag_wmask = '0;
      tag_wmask[p4_r.way*WAY_STATE_W+:WAY_STATE_W] = '1;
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
      .o_rsp          (o_rsp)
  );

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
  logic [N_CU-1:0] credit_range_ok;
  logic [     2:0] fill_atomic_ahead;

  assign fill_atomic_ahead = {
    p5_r.valid && p2_same_line_r[OLD_P5] && (p5_r.act == ACT_ATOMIC),
    p4_r.valid && p2_same_line_r[OLD_P4] && (p4_r.act == ACT_ATOMIC),
    p3_r.valid && p2_same_line_r[OLD_P3] && (p3_r.act == ACT_ATOMIC)
  };

  always_comb begin
    for (int unsigned cu = 0; cu < N_CU; cu++) begin
      credit_range_ok[cu] = credit_r[cu] <= XRSP_CNT_W'(XRSP_DEPTH);
    end
  end

  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &credit_range_ok)
  else $error("rl_l2_pipe: response credits out of range");

  a_credit_covers_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue.valid && !issue.fill |-> credit_r[issue.desc.src] >= XRSP_CNT_W'(issue.resv.beats))
  else $error("rl_l2_pipe: request issued without response credits");

  a_beats_within_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide.valid |-> decide.beats <= p2_r.resv.beats)
  else $error("rl_l2_pipe: more response beats than were reserved");

  a_victim_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid && decide.tw_valid |-> !i_lookup_held_ways[o_alloc.way])
  else $error("rl_l2_pipe: victim held by an MSHR");

  a_alloc_resources :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid |-> ((o_alloc.sectors == '0) || i_mshr_free) && (!o_alloc.wb || i_wb_free))
  else $error("rl_l2_pipe: allocation without a free MSHR or write-back entry");

  a_store_never_fetches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid && (p2_r.desc.hdr.op == OP_STORE) |-> (o_alloc.sectors == '0) && o_alloc.wb)
  else $error("rl_l2_pipe: store allocation with a fetch");

  a_evict_reads_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide.valid && decide.evict |-> (decide.rd_cols == '1) && decide.rd_bv && o_alloc_valid
                                     && o_alloc.wb && (decide.wb_idx == i_wb_free_idx))
  else $error("rl_l2_pipe: eviction without its victim read or write-back entry");

  a_merge_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_merge_valid |-> i_lookup_mshr_hit && i_lookup_mshr_merge_ok)
  else $error("rl_l2_pipe: merge into an MSHR that cannot take it");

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

  a_atomic_full_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide.valid && (decide.act == ACT_ATOMIC)
    |-> ((decide.tw_state.full & decide.desc.hdr.sectors) == decide.desc.hdr.sectors))
  else $error("rl_l2_pipe: atomic on a sector that is not full");

  a_atomic_read_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide.valid && (decide.act == ACT_ATOMIC) |-> ((decide.rd_cols & ~p2_r.resv.rd_cols) == '0))
  else $error("rl_l2_pipe: atomic reads a column it did not reserve");

  a_atomic_one_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p2_r.valid && !p2_r.fill && (p2_r.desc.hdr.op == OP_ATOMIC) |-> $onehot(
      p2_r.desc.hdr.sectors
  ))
  else $error("rl_l2_pipe: atomic without exactly one sector");

  a_one_present_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_r.valid && !p2_r.fill |-> $onehot0(
      p2_tag_match & p2_present_ways()
  ))
  else $error("rl_l2_pipe: line present in two ways");

  a_no_issue_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !issue.valid)
  else $error("rl_l2_pipe: pass issued during the tag walk");

  function automatic logic [L2_WAYS-1:0] p2_present_ways();
    logic [L2_WAYS-1:0] ways;
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      ways[way] = p2_ways[way].valid != '0;
    end
    return ways;
  endfunction
`endif

endmodule
