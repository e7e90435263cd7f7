// Decision stage of the L2 bank pipeline (P2). We first apply the tag and LRU
// state written by the passes ahead since this pass read its tag row, then
// check line hazards, the replay queue, the MSHR file and the host window,
// choose a victim and decide the pass. Allocations and merges go to the MSHR
// file this cycle. A stale or mismatched line is replaced in its own way.
module rl_l2_pipe_decide
  import rl_pkg::*;
  import rl_l2_pipe_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    // Clock and reset serve the checks only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    // P2 registers
    input  l2_issue_t                    i_p2,
    input  l2_way_t                      i_p2_ways             [L2_WAYS],
    input  logic       [    L2_WAYS-1:0] i_p2_tag_match,
    input  logic       [     PLRU_W-1:0] i_p2_lru,
    input  logic                         i_p2_cam_hit,
    input  logic                         i_p2_window,
    input  logic       [    N_OLDER-1:0] i_p2_same_set,
    input  logic       [    N_OLDER-1:0] i_p2_same_line,
    // Passes ahead, of which only the line, kind and state writes are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  l2_pass_t                     i_p3,
    input  l2_pass_t                     i_p4,
    input  l2_pass_t                     i_p5,
    /* verilator lint_on UNUSEDSIGNAL */
    input  l2_way_t                      i_p5_state,
    input  l2_tag_wr_t                   i_p6,
    // MSHR file
    input  logic                         i_lookup_mshr_hit,
    input  logic       [  L2_MSHR_W-1:0] i_lookup_mshr_idx,
    input  logic       [   N_SECTOR-1:0] i_lookup_mshr_sectors,
    input  logic                         i_lookup_mshr_merge_ok,
    input  logic                         i_lookup_wb_hit,
    input  logic       [    L2_WB_W-1:0] i_lookup_wb_idx,
    input  logic       [    L2_WAYS-1:0] i_lookup_held_ways,
    input  logic                         i_mshr_free,
    input  logic       [  L2_MSHR_W-1:0] i_mshr_free_idx,
    input  logic                         i_wb_free,
    input  logic       [    L2_WB_W-1:0] i_wb_free_idx,
    input  logic                         i_mshr_installed,
    input  logic                         i_lookup_mshr_window,
    input  logic       [   L2_GEN_W-1:0] i_lookup_mshr_gen,
    // Generation, window hold and write-through room
    input  logic       [   L2_GEN_W-1:0] i_gen,
    input  logic                         i_window_hold,
    input  logic       [L2_WT_CNT_W-1:0] i_wt_free,
    input  logic                         i_wt_lookup_hit,
    output logic                         o_alloc_valid,
    output l2_alloc_t                    o_alloc,
    output logic                         o_merge_valid,
    output logic       [  L2_MSHR_W-1:0] o_merge_idx,
    output logic       [   N_SECTOR-1:0] o_merge_sectors,
    output logic                         o_mshr_release,
    // Decided pass, to P3
    output l2_pass_t                     o_pass
);

  l2_way_t                p2_ways      [L2_WAYS];
  logic     [L2_WAYS-1:0] p2_tag_match;
  logic     [ PLRU_W-1:0] p2_lru;
  logic                   mshr_release;
  l2_pass_t               decide;

  // P2: state written by older passes since the tag read
  always_comb begin
    l2_tag_wr_t rec[N_OLDER];
    rec[OLD_P6]       = i_p6;
    rec[OLD_P5].valid = i_p5.valid && i_p5.tw_valid;
    rec[OLD_P5].set   = l2_set_of(i_p5.desc.hdr.laddr);
    rec[OLD_P5].ways  = tw_ways_of(i_p5);
    rec[OLD_P5].state = i_p5_state;
    rec[OLD_P4].valid = i_p4.valid && i_p4.tw_valid;
    rec[OLD_P4].set   = l2_set_of(i_p4.desc.hdr.laddr);
    rec[OLD_P4].ways  = tw_ways_of(i_p4);
    rec[OLD_P4].state = i_p4.tw_state;
    rec[OLD_P3].valid = i_p3.valid && i_p3.tw_valid;
    rec[OLD_P3].set   = l2_set_of(i_p3.desc.hdr.laddr);
    rec[OLD_P3].ways  = tw_ways_of(i_p3);
    rec[OLD_P3].state = i_p3.tw_state;
    p2_ways           = i_p2_ways;
    p2_tag_match      = i_p2_tag_match;
    for (int unsigned stage = 0; stage < N_OLDER; stage++) begin
      for (int unsigned way = 0; way < L2_WAYS; way++) begin
        if (rec[stage].valid && i_p2_same_set[stage] && rec[stage].ways[way]) begin
          p2_ways[way]      = rec[stage].state;
          p2_tag_match[way] = i_p2_same_line[stage];
        end
      end
    end
    p2_lru = i_p2_lru;
    if (i_p4.valid && i_p4.lru_touch && i_p2_same_set[OLD_P4]) begin
      p2_lru = plru_touch(p2_lru, i_p4.way);
    end
    if (i_p3.valid && i_p3.lru_touch && i_p2_same_set[OLD_P3]) begin
      p2_lru = plru_touch(p2_lru, i_p3.way);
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
    logic                    win;
    logic     [ L2_WAYS-1:0] way_stale;
    logic     [ L2_WAYS-1:0] way_served;
    logic     [ L2_WAYS-1:0] way_other;
    logic     [ L2_WAYS-1:0] replace_vec;
    logic                    replace;
    logic     [ L2_WAYS-1:0] scrub_clear;
    logic     [         1:0] wt_inflight;
    logic                    wt_room;
    logic                    fetch_needed;
    logic                    win_block;
    logic                    mshr_kind_ok;

    older[0]   = i_p3;
    older[1]   = i_p4;
    older[2]   = i_p5;
    older_line = {i_p2_same_line[OLD_P5], i_p2_same_line[OLD_P4], i_p2_same_line[OLD_P3]};
    older_set  = {i_p2_same_set[OLD_P5], i_p2_same_set[OLD_P4], i_p2_same_set[OLD_P3]};

    // Scrub and acknowledgment passes carry no line of their own
    for (int unsigned stage = 0; stage < 3; stage++) begin
      if ((older[stage].act == ACT_SCRUB) || (older[stage].act == ACT_ACK)) begin
        older_line[stage] = 1'b0;
      end
    end

    laddr    = i_p2.desc.hdr.laddr;
    sectors  = i_p2.desc.hdr.sectors;
    is_load   = i_p2.desc.hdr.op == OP_LOAD;
    is_store  = i_p2.desc.hdr.op == OP_STORE;
    is_atomic = i_p2.desc.hdr.op == OP_ATOMIC;

    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      any_valid[way] = p2_ways[way].valid != '0;
      any_dirty[way] = p2_ways[way].dirty != '0;
    end

    // A window line of another generation is stale unless this load or atomic
    // waited on the fetch that brought it in and finds all its sectors. A line
    // of the other kind (window or not) is replaced as well.
    win = i_p2_window;
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      way_stale[way] = p2_ways[way].window && (p2_ways[way].gen != i_gen);
      way_served[way] = i_p2.desc.served && !is_store && (p2_ways[way].gen == i_p2.desc.served_gen)
                        && ((sectors & ~p2_ways[way].full) == '0);
      way_other[way] = p2_ways[way].window != win;
    end
    scrub_clear = any_valid & way_stale & ~i_lookup_held_ways;
    present_vec = p2_tag_match & any_valid;
    replace_vec = present_vec & (way_other | (way_stale & ~way_served));
    replace = replace_vec != '0;
    present = (present_vec != '0) && !replace;
    hit_way = first_way(present_vec);
    hit_state = p2_ways[hit_way];
    missing = present ? (sectors & ~hit_state.full) : sectors;
    merge_sectors = missing & ~i_lookup_mshr_sectors;

    // Write-through entries: the room left after the passes that will push
    wt_inflight = 2'(i_p3.valid && i_p3.wt) + 2'(i_p4.valid && i_p4.wt) + 2'(i_p5.valid && i_p5.wt);
    wt_room = i_wt_free > L2_WT_CNT_W'(wt_inflight);

    // New window traffic waits while the window is held. A window fetch also
    // waits for a write-through of its line, so it cannot read the host ahead
    // of it, and a window store or atomic needs a write-through entry.
    fetch_needed = (is_load || is_atomic) && !(present && (missing == '0));
    win_block = win && (((is_store || is_atomic) && (i_window_hold || !wt_room))
                        || (fetch_needed && (i_window_hold || i_wt_lookup_hit)));
    mshr_kind_ok = (i_lookup_mshr_window == win) && (!win || (i_lookup_mshr_gen == i_gen));

    // Atomics on our word ahead of us. The one in P3 hands its result over
    // at P4. One in P4 is harmless only behind that hand-over, since our P3
    // read would miss its write, and one in P5 has written by our P3 read.
    for (int unsigned stage = 0; stage < 3; stage++) begin
      chain[stage] = older[stage].valid && older_line[stage] && (older[stage].act == ACT_ATOMIC)
                     && same_word(older[stage].desc, i_p2.desc);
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
      if (i_p2.queued && (older[stage].act == ACT_REPLAY)
          && (!older[stage].queued || (older[stage].follow && (stage != 0)))) begin
        exempt[stage] = 1'b1;
      end
    end

    // Same-line passes ahead of us, and lines they are evicting
    conflict = 1'b0;
    in_use   = '0;
    for (int unsigned stage = 0; stage < 3; stage++) begin
      if (older[stage].valid && older_line[stage] && !exempt[stage]
          && (older[stage].writer || i_p2.resv.writer)) begin
        conflict = 1'b1;
      end
      if (older[stage].valid && older[stage].evict && (older[stage].victim_laddr == laddr)) begin
        conflict = 1'b1;
      end
      if (older[stage].valid && older[stage].access && older_set[stage]) begin
        in_use[older[stage].way] = 1'b1;
      end
    end
    line_wait  = conflict || (!i_p2.queued && i_p2_cam_hit) || i_lookup_wb_hit;

    // Victim: an invalid way, else pseudo-LRU among free ways. Stores avoid
    // dirty ways while they can, because a dirty victim costs a write-back.
    cand       = ~(in_use | i_lookup_held_ways);
    clean_cand = cand & ~any_dirty;
    pick_from  = (is_store && (clean_cand != '0)) ? clean_cand : cand;
    if (replace) begin
      victim = hit_way;
    end else if ((cand & ~any_valid) != '0) begin
      victim = first_way(cand & ~any_valid);
    end else begin
      victim = plru_pick(p2_lru, pick_from);
    end
    victim_laddr         = laddr_of(BANK_W'(BANK), l2_set_of(laddr), p2_ways[victim].tag);
    victim_full          = p2_ways[victim].full;
    victim_dirty_sectors = p2_ways[victim].dirty;
    victim_dirty         = victim_dirty_sectors != '0;
    victim_read_clash    = i_p4.valid && ((i_p4.wr_cols != '0) || i_p4.wr_bv);

    new_line             = '0;
    new_line.tag         = l2_tag_of(laddr);
    new_line.window      = win;
    new_line.gen         = i_gen;
    ok                   = i_p2.fill_sectors & ~i_p2.fill_err;

    decide               = '0;
    decide.valid         = i_p2.valid;
    decide.desc          = i_p2.desc;
    decide.queued        = i_p2.queued;
    decide.qidx          = i_p2.qidx;
    decide.follow        = i_p2.follow;
    decide.writer        = i_p2.resv.writer;
    decide.credit_ret    = i_p2.resv.beats;
    decide.mshr          = i_p2.mshr;

    o_alloc_valid        = 1'b0;
    o_alloc              = '0;
    o_alloc.laddr        = laddr;
    o_alloc.window       = win;
    o_alloc.gen          = i_gen;
    o_merge_valid        = 1'b0;
    o_merge_idx          = i_lookup_mshr_idx;
    o_merge_sectors      = merge_sectors;

    if (!i_p2.valid) begin
      decide.act = ACT_NONE;
    end else if (i_p2.fill) begin
      // Fetched sectors without an error become full
      decide.act            = ACT_FILL;
      decide.way            = i_p2.fill_way;
      decide.access         = 1'b1;
      decide.rd_cols        = ok;
      decide.rd_bv          = ok != '0;
      decide.wr_cols        = ok;
      decide.base_valid     = p2_ways[i_p2.fill_way].valid;
      decide.base_full      = p2_ways[i_p2.fill_way].full;
      decide.tw_valid       = 1'b1;
      decide.tw_state       = p2_ways[i_p2.fill_way];
      decide.tw_state.tag   = l2_tag_of(laddr);
      decide.tw_state.valid = p2_ways[i_p2.fill_way].valid | ok;
      decide.tw_state.full  = p2_ways[i_p2.fill_way].full | ok;
      decide.fill_err       = i_p2.fill_err;
    end else if (i_p2.scrub) begin
      // Clear the stale window lines of the set that no MSHR holds
      decide.act        = ACT_SCRUB;
      decide.tw_valid   = scrub_clear != '0;
      decide.scrub_ways = scrub_clear;
    end else if (i_p2.ack) begin
      // Response of a finished write-through, presented at P4
      decide.act   = ACT_ACK;
      decide.beats = 2'd1;
    end else if (i_p2.qerr || !(is_load || is_store || is_atomic)) begin
      // Read error on a sector we waited for
      decide.act   = ACT_RSP_ERR;
      decide.beats = 2'd1;
    end else if (conflict || (!i_p2.queued && i_p2_cam_hit)) begin
      decide.act       = ACT_REPLAY;
      decide.wait_kind = WAIT_NONE;
    end else if (i_lookup_wb_hit) begin
      decide.act       = ACT_REPLAY;
      decide.wait_kind = WAIT_WB;
      decide.wait_idx  = WAIT_IDX_W'(i_lookup_wb_idx);
    end else if (i_lookup_mshr_hit && !i_mshr_installed) begin
      // A window request may be served once from a fetch of this generation,
      // or from the one it already waited on when the generation moved
      decide.wait_kind = WAIT_MSHR;
      decide.wait_idx = WAIT_IDX_W'(i_lookup_mshr_idx);
      decide.desc.served     = win && (mshr_kind_ok || (i_p2.desc.served && i_lookup_mshr_window
                                                        && (i_p2.desc.served_gen == i_lookup_mshr_gen)));
      decide.desc.served_gen = i_lookup_mshr_gen;
      if ((is_load || is_atomic) && i_lookup_mshr_merge_ok && (merge_sectors != '0) && mshr_kind_ok
          && !(win && (i_window_hold || i_wt_lookup_hit))) begin
        decide.act    = ACT_MERGE;
        o_merge_valid = 1'b1;
      end else begin
        decide.act = ACT_REPLAY;
      end
    end else if (win_block) begin
      // Under hold the request waits in the queue for the hold to end.
      // Replaying it at once would keep the pipeline and its tile's credits
      // busy for as long as the hold lasts.
      decide.act = ACT_REPLAY;
      if (i_window_hold) begin
        decide.wait_kind = WAIT_RESOURCE;
        decide.wait_idx  = RES_HOLD;
      end else begin
        decide.wait_kind = WAIT_NONE;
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
      decide.beats     = is_load ? i_p2.resv.beats : 2'd1;
      decide.rd_cols   = i_p2.resv.rd_cols;
      decide.rd_bv     = i_p2.resv.rd_bv;
      if (is_store) begin
        decide.wr_cols        = i_p2.resv.wr_cols;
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
    end else if (replace && !cand[hit_way]) begin
      // The line to replace is still in use by a pass ahead or held
      decide.act       = ACT_REPLAY;
      decide.wait_kind = in_use[hit_way] ? WAIT_NONE : WAIT_RESOURCE;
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
      decide.rd_cols        = i_p2.resv.rd_cols;
      decide.rd_bv          = 1'b1;
      decide.wr_cols        = i_p2.resv.wr_cols;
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
      decide.wr_cols        = i_p2.resv.wr_cols;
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

    // Window lines are never dirty. Their stores and atomics answer only once
    // written through, so they present nothing at P4 and give back the beat.
    decide.window = i_p2.valid && win && !i_p2.fill && !i_p2.scrub && !i_p2.ack;
    if (decide.window) begin
      decide.tw_state.dirty = '0;
      if ((decide.act == ACT_STORE) || (decide.act == ACT_ATOMIC)) begin
        decide.wt    = 1'b1;
        decide.beats = '0;
      end
      if (decide.act == ACT_MISS) begin
        decide.desc.served     = 1'b1;
        decide.desc.served_gen = i_gen;
      end
    end

    decide.credit_ret = i_p2.resv.beats - decide.beats;

    // The first request past the line hazards releases an installed MSHR
    mshr_release = i_p2.valid && !i_p2.fill && !i_p2.scrub && !i_p2.ack && i_mshr_installed
                   && ((decide.act == ACT_RSP_ERR) || !line_wait);
  end

  assign o_mshr_release = mshr_release;
  assign o_pass         = decide;

`ifndef SYNTHESIS
  a_beats_within_reservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide.valid |-> decide.beats <= i_p2.resv.beats)
  else $error("rl_l2_pipe_decide: more response beats than were reserved");

  a_victim_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid && decide.tw_valid |-> !i_lookup_held_ways[o_alloc.way])
  else $error("rl_l2_pipe_decide: victim held by an MSHR");

  a_alloc_resources :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid |-> ((o_alloc.sectors == '0) || i_mshr_free) && (!o_alloc.wb || i_wb_free))
  else $error("rl_l2_pipe_decide: allocation without a free MSHR or write-back entry");

  a_store_never_fetches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_valid && (i_p2.desc.hdr.op == OP_STORE) |-> (o_alloc.sectors == '0) && o_alloc.wb)
  else $error("rl_l2_pipe_decide: store allocation with a fetch");

  a_evict_reads_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide.valid && decide.evict |-> (decide.rd_cols == '1) && decide.rd_bv && o_alloc_valid
                                     && o_alloc.wb && (decide.wb_idx == i_wb_free_idx))
  else $error("rl_l2_pipe_decide: eviction without its victim read or write-back entry");

  a_merge_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_merge_valid |-> i_lookup_mshr_hit && i_lookup_mshr_merge_ok)
  else $error("rl_l2_pipe_decide: merge into an MSHR that cannot take it");

  a_atomic_full_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide.valid && (decide.act == ACT_ATOMIC)
    |-> ((decide.tw_state.full & decide.desc.hdr.sectors) == decide.desc.hdr.sectors))
  else $error("rl_l2_pipe_decide: atomic on a sector that is not full");

  a_atomic_read_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide.valid && (decide.act == ACT_ATOMIC) |-> ((decide.rd_cols & ~i_p2.resv.rd_cols) == '0))
  else $error("rl_l2_pipe_decide: atomic reads a column it did not reserve");

  a_atomic_one_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_p2.valid && !i_p2.fill && (i_p2.desc.hdr.op == OP_ATOMIC) |-> $onehot(
      i_p2.desc.hdr.sectors
  ))
  else $error("rl_l2_pipe_decide: atomic without exactly one sector");

  a_one_present_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p2.valid && !i_p2.fill |-> $onehot0(
      p2_tag_match & p2_present_ways()
  ))
  else $error("rl_l2_pipe_decide: line present in two ways");

  a_wt_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide.valid && decide.wt |-> i_wt_free > (L2_WT_CNT_W'(i_p3.valid && i_p3.wt)
                                               + L2_WT_CNT_W'(i_p4.valid && i_p4.wt)
                                               + L2_WT_CNT_W'(i_p5.valid && i_p5.wt)))
  else $error("rl_l2_pipe_decide: write-through without a free entry");

  a_scrub_skips_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide.valid && (decide.act == ACT_SCRUB) |-> ((decide.scrub_ways & i_lookup_held_ways) == '0))
  else $error("rl_l2_pipe_decide: scrub pass clears a held way");

  a_window_never_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide.valid && decide.tw_valid && decide.tw_state.window |-> (decide.tw_state.dirty == '0))
  else $error("rl_l2_pipe_decide: window line written dirty");

  a_hold_no_new_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_window_hold && decide.window |-> !(o_merge_valid || decide.wt
                                         || (o_alloc_valid && (o_alloc.sectors != '0))))
  else $error("rl_l2_pipe_decide: new window traffic decided while the window is held");

  function automatic logic [L2_WAYS-1:0] p2_present_ways();
    logic [L2_WAYS-1:0] ways;
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      ways[way] = p2_ways[way].valid != '0;
    end
    return ways;
  endfunction
`endif

endmodule
