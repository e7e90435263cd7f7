// Replay queue of the L2 bank pipeline. Requests that cannot finish wait here
// with their cause, and keep their place until they complete, so a request
// that replays again never falls behind a younger one. Requests to one line
// form a chain in arrival order and only the head of a chain is released,
// except that an atomic on the word of the atomic released the cycle before
// follows it at once and takes its result. The ready heads of each tile take
// turns, and a tile's turn waits for its credits, so no entry can be passed
// over for ever.
module rl_l2_pipe_replay
  import rl_pkg::*;
  import rl_l2_pipe_pkg::*;
#(
    parameter int unsigned DEPTH = L2_REPLAY
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Line lookup for P1
    input  logic     [   LADDR_W-1:0] i_cam_laddr,
    output logic                      o_cam_hit,
    // Release into P0
    input  logic     [      N_CU-1:0] i_credit_one,
    input  logic     [      N_CU-1:0] i_credit_two,
    input  logic     [  N_SECTOR-1:0] i_busy_cols,
    input  logic                      i_busy_bv,
    input  logic                      i_busy_rsp,
    output logic                      o_pick_valid,
    output logic     [  RQ_IDX_W-1:0] o_pick_idx,
    output l2_desc_t                  o_pick_desc,
    output logic                      o_pick_err,
    output logic                      o_pick_follow,
    output logic                      o_pick_slot_ok,
    input  logic                      i_pick_take,
    // Pass in P1, for atomics that follow it
    input  logic                      i_p1_valid,
    input  logic     [  RQ_IDX_W-1:0] i_p1_idx,
    input  l2_desc_t                  i_p1_desc,
    // Outcome of a pass at P3
    input  logic                      i_upd_valid,
    input  logic                      i_upd_new,
    input  logic     [  RQ_IDX_W-1:0] i_upd_idx,
    input  logic                      i_upd_done,
    input  l2_wait_e                  i_upd_wait,
    input  logic     [WAIT_IDX_W-1:0] i_upd_wait_idx,
    input  l2_desc_t                  i_upd_desc,
    // Wake-ups
    input  logic                      i_install_valid,
    input  logic     [ L2_MSHR_W-1:0] i_install_idx,
    input  logic     [  N_SECTOR-1:0] i_install_err,
    input  logic                      i_release_valid,
    input  logic                      i_wb_release_valid,
    input  logic     [   L2_WB_W-1:0] i_wb_release_idx,
    input  logic                      i_window_hold,
    output logic     [  RQ_CNT_W-1:0] o_free_count
);

  // Cycles a claimed turn may lack its credits before the input is stopped
  localparam int unsigned CLAIM_WAIT = 32;
  localparam int unsigned CLAIM_W = $clog2(CLAIM_WAIT + 1);

  typedef struct packed {
    logic                  valid;
    logic                  issued;
    l2_wait_e              wait_kind;
    logic [WAIT_IDX_W-1:0] wait_idx;
    logic                  err;
    logic                  pred_valid;
    logic [RQ_IDX_W-1:0]   pred;
    logic                  tail;
    logic                  served;
    logic [L2_GEN_W-1:0]   served_gen;
  } entry_t;

  // Descriptor fields other than the line address
  typedef struct packed {
    xid_t                    id;
    logic [2:0]              op;
    logic [3:0]              aop;
    logic                    asize;
    logic [1:0]              scope;
    logic [1:0]              sem;
    logic [N_SECTOR-1:0]     sectors;
    logic [CU_W-1:0]         src;
    logic [L2_PAYLOAD_W-1:0] pidx;
    logic [WORD_IDX_W-1:0]   word;
  } info_t;

  entry_t                 entry_r              [DEPTH];
  entry_t                 entry_nxt            [DEPTH];

  // The descriptors are kept as two arrays, line address and the rest, so
  // that neither is inferred as a memory of more than 4,096 bits
  logic   [  LADDR_W-1:0] laddr_r              [DEPTH];
  info_t                  info_r               [DEPTH];

  logic   [    DEPTH-1:0] eligible;
  logic   [    DEPTH-1:0] head_ready;
  logic   [    DEPTH-1:0] two_beats;
  logic   [    DEPTH-1:0] slot_ok;
  logic   [    DEPTH-1:0] follow;
  logic   [    DEPTH-1:0] chain_hit;
  logic   [    DEPTH-1:0] cam_match;
  logic   [ RQ_IDX_W-1:0] chain_idx;
  logic   [ RQ_IDX_W-1:0] alloc_idx;
  logic   [ RQ_IDX_W-1:0] rr_ptr_r;
  logic   [ RQ_CNT_W-1:0] free_count_r;
  logic                   enq;
  logic                   retire;

  // Wake-ups of the previous cycle, for passes decided before them
  logic                   install_prev_valid_r;
  logic   [L2_MSHR_W-1:0] install_prev_idx_r;
  logic   [ N_SECTOR-1:0] install_prev_err_r;
  logic                   release_prev_valid_r;
  logic                   wb_prev_valid_r;
  logic   [  L2_WB_W-1:0] wb_prev_idx_r;

  logic                   upd_woken;
  logic                   upd_err;

  // Turns of the tiles
  logic   [     N_CU-1:0] turn_found;
  logic   [ RQ_IDX_W-1:0] turn_idx             [ N_CU];
  logic   [ RQ_IDX_W-1:0] turn_ptr_r           [ N_CU];
  logic   [     N_CU-1:0] claim_valid_r;
  logic   [ RQ_IDX_W-1:0] claim_idx_r          [ N_CU];
  logic   [     N_CU-1:0] claim_two_r;
  logic   [ RQ_IDX_W-1:0] turn_cur             [ N_CU];
  logic   [     N_CU-1:0] turn_taken;
  logic   [     N_CU-1:0] claim_short;
  logic   [     N_CU-1:0] claim_starved;
  logic   [  CLAIM_W-1:0] claim_wait_r         [ N_CU];

  assign enq    = i_upd_valid && i_upd_new && !i_upd_done;
  assign retire = i_upd_valid && !i_upd_new && i_upd_done;

  // Line lookups. An entry in flight is left out of the P1 lookup, because
  // the P2 hazard checks already see it in P3 to P5 and it is back in the
  // lookup by the time a later request reaches P1. Counting it would send
  // every request behind a released chain to the queue again.
  always_comb begin
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      cam_match[idx] = entry_r[idx].valid && !entry_r[idx].issued && (laddr_r[idx] == i_cam_laddr);
      chain_hit[idx] = entry_r[idx].valid && entry_r[idx].tail
                       && (laddr_r[idx] == i_upd_desc.hdr.laddr);
    end
  end

  assign o_cam_hit = |cam_match;

  always_comb begin
    chain_idx = '0;
    alloc_idx = '0;
    for (int idx = DEPTH - 1; idx >= 0; idx--) begin
      if (chain_hit[idx]) begin
        chain_idx = RQ_IDX_W'(idx);
      end
      if (!entry_r[idx].valid) begin
        alloc_idx = RQ_IDX_W'(idx);
      end
    end
  end

  // A wait whose wake-up has already gone by is ready at once
  always_comb begin
    upd_woken = 1'b0;
    upd_err   = 1'b0;
    case (i_upd_wait)
      WAIT_MSHR: begin
        if (i_install_valid && (i_install_idx == L2_MSHR_W'(i_upd_wait_idx))) begin
          upd_woken = 1'b1;
          upd_err   = (i_install_err & i_upd_desc.hdr.sectors) != '0;
        end
        if (install_prev_valid_r && (install_prev_idx_r == L2_MSHR_W'(i_upd_wait_idx))) begin
          upd_woken = 1'b1;
          upd_err   = upd_err || ((install_prev_err_r & i_upd_desc.hdr.sectors) != '0);
        end
      end
      WAIT_WB: begin
        upd_woken = (i_wb_release_valid && (i_wb_release_idx == L2_WB_W'(i_upd_wait_idx)))
                    || (wb_prev_valid_r && (wb_prev_idx_r == L2_WB_W'(i_upd_wait_idx)));
      end
      WAIT_RESOURCE: begin
        if (i_upd_wait_idx == RES_HOLD) begin
          upd_woken = !i_window_hold;
        end else begin
          upd_woken = i_release_valid || i_wb_release_valid || release_prev_valid_r
                      || wb_prev_valid_r;
        end
      end
      default: begin
        upd_woken = 1'b1;
      end
    endcase
    upd_err = upd_err && fetches(i_upd_desc.hdr.op);
  end

  // Release candidates. An atomic whose predecessor was released last cycle
  // and names the same word goes right behind it and reads nothing, because
  // it takes the result register at P4. If the predecessor does not complete,
  // P2 sends the follower back and it waits as before.
  //
  // The pick does not look at the slots held by the passes ahead. P0 waits
  // for the slots of the entry picked and holds back new writers meanwhile.
  // Skipping an entry whose column is busy would let a stream of same-word
  // atomics, which write that column every cycle, keep it out for ever. Nor
  // does the pick skip a tile's claimed turn for its credits (see below).
  always_comb begin
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      // Write slots are not checked here, only what the entry reads
      /* verilator lint_off UNUSEDSIGNAL */
      l2_resv_t resv;
      /* verilator lint_on UNUSEDSIGNAL */
      logic     credit_ok;
      logic     turn_ok;
      resv = resv_of(info_r[idx].op, info_r[idx].sectors, entry_r[idx].err);
      follow[idx] = entry_r[idx].pred_valid && i_p1_valid && (entry_r[idx].pred == i_p1_idx)
                    && !entry_r[idx].err && same_word(i_p1_desc,
                                                      desc_of(laddr_r[idx], info_r[idx]));
      if (follow[idx]) begin
        resv.rd_cols = '0;
      end
      two_beats[idx] = resv.beats == 2'd2;
      credit_ok = two_beats[idx] ? i_credit_two[info_r[idx].src] : i_credit_one[info_r[idx].src];
      turn_ok = !claim_valid_r[info_r[idx].src] || (claim_idx_r[info_r[idx].src] == RQ_IDX_W'(idx));
      head_ready[idx] = entry_r[idx].valid && !entry_r[idx].issued
                        && (entry_r[idx].wait_kind == WAIT_NONE) && !entry_r[idx].pred_valid;
      eligible[idx] = entry_r[idx].valid && !entry_r[idx].issued
                      && (entry_r[idx].wait_kind == WAIT_NONE)
                      && (!entry_r[idx].pred_valid || follow[idx]) && credit_ok && turn_ok;
      slot_ok[idx] = ((resv.rd_cols & i_busy_cols) == '0) && !(resv.rd_bv && i_busy_bv)
                     && !i_busy_rsp;
    end
  end

  // Round robin from the pointer
  always_comb begin
    logic found;
    found      = 1'b0;
    o_pick_idx = '0;
    for (int idx = DEPTH - 1; idx >= 0; idx--) begin
      if (eligible[idx]) begin
        o_pick_idx = RQ_IDX_W'(idx);
      end
    end
    for (int idx = DEPTH - 1; idx >= 0; idx--) begin
      if (eligible[idx] && (RQ_IDX_W'(idx) >= rr_ptr_r)) begin
        o_pick_idx = RQ_IDX_W'(idx);
        found      = 1'b1;
      end
    end
    o_pick_valid = found || (eligible != '0);
  end

  // Turns. Each tile's next ready chain head, from the tile's own pointer, is
  // claimed unless it is released in this cycle. While a tile's turn is
  // claimed, no other entry of that tile is picked, followers included, so the
  // tile's credits build up for the claimed entry. Without turns, an entry that
  // needs two credits could miss them for ever while entries of its tile that
  // need one keep taking them. The pointer moves past a turn when it is
  // released.
  always_comb begin
    for (int unsigned cu = 0; cu < N_CU; cu++) begin
      logic [DEPTH-1:0] mine;
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        mine[idx] = head_ready[idx] && (info_r[idx].src == CU_W'(cu));
      end
      turn_idx[cu] = '0;
      for (int idx = DEPTH - 1; idx >= 0; idx--) begin
        if (mine[idx]) begin
          turn_idx[cu] = RQ_IDX_W'(idx);
        end
      end
      for (int idx = DEPTH - 1; idx >= 0; idx--) begin
        if (mine[idx] && (RQ_IDX_W'(idx) >= turn_ptr_r[cu])) begin
          turn_idx[cu] = RQ_IDX_W'(idx);
        end
      end
      turn_found[cu] = mine != '0;
      turn_cur[cu] = claim_valid_r[cu] ? claim_idx_r[cu] : turn_idx[cu];
      turn_taken[cu] = i_pick_take && (claim_valid_r[cu] || turn_found[cu])
                       && (o_pick_idx == turn_cur[cu]);
      claim_short[cu] = claim_valid_r[cu]
                        && !(claim_two_r[cu] ? i_credit_two[cu] : i_credit_one[cu]);
      claim_starved[cu] = claim_wait_r[cu] == CLAIM_W'(CLAIM_WAIT);
    end
  end

  // Turn pointers and claims
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned cu = 0; cu < N_CU; cu++) begin
        turn_ptr_r[cu]   <= '0;
        claim_idx_r[cu]  <= '0;
        claim_wait_r[cu] <= '0;
      end
      claim_valid_r <= '0;
      claim_two_r   <= '0;
    end else begin
      for (int unsigned cu = 0; cu < N_CU; cu++) begin
        if (turn_taken[cu]) begin
          turn_ptr_r[cu] <= (turn_cur[cu] == RQ_IDX_W'(DEPTH - 1)) ? '0 : turn_cur[cu] + 1'b1;
        end
        if (claim_valid_r[cu]) begin
          if (turn_taken[cu]) begin
            claim_valid_r[cu] <= 1'b0;
            claim_wait_r[cu]  <= '0;
          end else if (claim_short[cu] && !claim_starved[cu]) begin
            claim_wait_r[cu] <= claim_wait_r[cu] + 1'b1;
          end
        end else if (turn_found[cu] && !turn_taken[cu]) begin
          claim_valid_r[cu] <= 1'b1;
          claim_idx_r[cu]   <= turn_idx[cu];
          claim_two_r[cu]   <= two_beats[turn_idx[cu]];
        end
      end
    end
  end

  always_comb begin
    o_pick_desc            = desc_of(laddr_r[o_pick_idx], info_r[o_pick_idx]);
    o_pick_desc.served     = entry_r[o_pick_idx].served;
    o_pick_desc.served_gen = entry_r[o_pick_idx].served_gen;
  end

  assign o_pick_err    = entry_r[o_pick_idx].err;
  assign o_pick_follow = follow[o_pick_idx];
  assign o_pick_slot_ok = slot_ok[o_pick_idx];

  // Entry state
  always_comb begin
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      entry_nxt[idx] = entry_r[idx];

      // Wake-ups
      case (entry_r[idx].wait_kind)
        WAIT_MSHR: begin
          if (i_install_valid && (i_install_idx == L2_MSHR_W'(entry_r[idx].wait_idx))) begin
            entry_nxt[idx].wait_kind = WAIT_NONE;
            if (fetches(info_r[idx].op) && ((i_install_err & info_r[idx].sectors) != '0)) begin
              entry_nxt[idx].err = 1'b1;
            end
          end
        end
        WAIT_WB: begin
          if (i_wb_release_valid && (i_wb_release_idx == L2_WB_W'(entry_r[idx].wait_idx))) begin
            entry_nxt[idx].wait_kind = WAIT_NONE;
          end
        end
        WAIT_RESOURCE: begin
          if ((entry_r[idx].wait_idx == RES_HOLD) ? !i_window_hold
                                                  : (i_release_valid || i_wb_release_valid)) begin
            entry_nxt[idx].wait_kind = WAIT_NONE;
          end
        end
        default: begin
        end
      endcase

      // The next in line moves up when its predecessor completes
      if (retire && entry_r[idx].pred_valid && (entry_r[idx].pred == i_upd_idx)) begin
        entry_nxt[idx].pred_valid = 1'b0;
      end

      if (i_pick_take && (o_pick_idx == RQ_IDX_W'(idx))) begin
        entry_nxt[idx].issued = 1'b1;
      end

      // Outcome of a released entry
      if (i_upd_valid && !i_upd_new && (i_upd_idx == RQ_IDX_W'(idx))) begin
        if (i_upd_done) begin
          entry_nxt[idx] = '0;
        end else begin
          entry_nxt[idx].issued     = 1'b0;
          entry_nxt[idx].wait_kind  = upd_woken ? WAIT_NONE : i_upd_wait;
          entry_nxt[idx].wait_idx   = i_upd_wait_idx;
          entry_nxt[idx].err        = upd_err;
          entry_nxt[idx].served     = i_upd_desc.served;
          entry_nxt[idx].served_gen = i_upd_desc.served_gen;
        end
      end

      // New entry joins the tail of its line
      if (enq && chain_hit[idx]) begin
        entry_nxt[idx].tail = 1'b0;
      end
      if (enq && (alloc_idx == RQ_IDX_W'(idx))) begin
        entry_nxt[idx].valid      = 1'b1;
        entry_nxt[idx].issued     = 1'b0;
        entry_nxt[idx].wait_kind  = upd_woken ? WAIT_NONE : i_upd_wait;
        entry_nxt[idx].wait_idx   = i_upd_wait_idx;
        entry_nxt[idx].err        = upd_err;
        entry_nxt[idx].pred_valid = chain_hit != '0;
        entry_nxt[idx].pred       = chain_idx;
        entry_nxt[idx].tail       = 1'b1;
        entry_nxt[idx].served     = i_upd_desc.served;
        entry_nxt[idx].served_gen = i_upd_desc.served_gen;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        entry_r[idx] <= '0;
      end
      rr_ptr_r             <= '0;
      free_count_r         <= RQ_CNT_W'(DEPTH);
      install_prev_valid_r <= 1'b0;
      release_prev_valid_r <= 1'b0;
      wb_prev_valid_r      <= 1'b0;
    end else begin
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        entry_r[idx] <= entry_nxt[idx];
      end
      if (i_pick_take) begin
        rr_ptr_r <= (o_pick_idx == RQ_IDX_W'(DEPTH - 1)) ? '0 : o_pick_idx + 1'b1;
      end
      free_count_r         <= free_count_r - RQ_CNT_W'(enq) + RQ_CNT_W'(retire);
      install_prev_valid_r <= i_install_valid;
      release_prev_valid_r <= i_release_valid;
      wb_prev_valid_r      <= i_wb_release_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    install_prev_idx_r <= i_install_idx;
    install_prev_err_r <= i_install_err;
    wb_prev_idx_r <= i_wb_release_idx;
    if (enq) begin
      laddr_r[alloc_idx] <= i_upd_desc.hdr.laddr;
      info_r[alloc_idx]  <= info_of(i_upd_desc);
    end
  end

  // A turn that has lacked its credits for CLAIM_WAIT cycles stops the bank
  // input, so that no new request of its tile takes them. Its tile drains its
  // responses, and acknowledgments are then the only other users of its
  // credits.
  assign o_free_count = (claim_starved != '0) ? '0 : free_count_r;

  // Loads and atomics wait for fetched sectors, so a read error answers them
  function automatic logic fetches(input logic [2:0] op);
    return (op == OP_LOAD) || (op == OP_ATOMIC);
  endfunction

  // Served state is kept with the entry, not in its descriptor fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic info_t info_of(input l2_desc_t full);
    info_t info;
    info.id      = full.hdr.id;
    info.op      = full.hdr.op;
    info.aop     = full.hdr.aop;
    info.asize   = full.hdr.asize;
    info.scope   = full.hdr.scope;
    info.sem     = full.hdr.sem;
    info.sectors = full.hdr.sectors;
    info.src     = full.src;
    info.pidx    = full.pidx;
    info.word    = full.word;
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic l2_desc_t desc_of(input logic [LADDR_W-1:0] laddr, input info_t info);
    l2_desc_t full;
    full.hdr.id      = info.id;
    full.hdr.op      = info.op;
    full.hdr.aop     = info.aop;
    full.hdr.asize   = info.asize;
    full.hdr.scope   = info.scope;
    full.hdr.sem     = info.sem;
    full.hdr.laddr   = laddr;
    full.hdr.sectors = info.sectors;
    full.src         = info.src;
    full.pidx        = info.pidx;
    full.word        = info.word;
    full.served      = 1'b0;
    full.served_gen  = '0;
    return full;
  endfunction

`ifndef SYNTHESIS
  logic             alloc_any;
  logic [DEPTH-1:0] valid_vec;
  logic [DEPTH-1:0] tail_vec;

  always_comb begin
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      valid_vec[idx] = entry_r[idx].valid;
      tail_vec[idx]  = entry_r[idx].valid && entry_r[idx].tail
                       && (laddr_r[idx] == i_upd_desc.hdr.laddr);
    end
  end

  assign alloc_any = !(&valid_vec);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq |-> alloc_any)
  else $error("rl_l2_pipe_replay: enqueue into a full replay queue");

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(free_count_r) == (DEPTH - $countones(
      valid_vec
  )))
  else $error("rl_l2_pipe_replay: free count does not match the valid entries");

  a_one_tail_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tail_vec))
  else $error("rl_l2_pipe_replay: two chain tails for one line");

  a_take_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_take |-> o_pick_valid)
  else $error("rl_l2_pipe_replay: release without an eligible entry");

  a_update_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_upd_valid && !i_upd_new) |-> entry_r[i_upd_idx].valid && entry_r[i_upd_idx].issued)
  else $error("rl_l2_pipe_replay: outcome for an entry that was not released");

  a_follow_behind_p1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pick_take && o_pick_follow |-> i_p1_valid && (o_pick_desc.hdr.laddr == i_p1_desc.hdr.laddr)
                                     && (o_pick_desc.hdr.op == OP_ATOMIC))
  else $error("rl_l2_pipe_replay: atomic released behind a pass that is not its predecessor");

  a_retire_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire |-> !entry_r[i_upd_idx].pred_valid)
  else $error("rl_l2_pipe_replay: an entry completed ahead of its predecessor");

  a_new_not_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_upd_valid && i_upd_new && i_upd_done))
  else $error("rl_l2_pipe_replay: a new request reported as done");

  // Nothing lost or duplicated: a new entry takes a free slot, and an entry
  // is released only while it waits in the queue
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enq |-> !entry_r[alloc_idx].valid)
  else $error("rl_l2_pipe_replay: new entry written over a valid one");

  a_pick_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pick_take |-> entry_r[o_pick_idx].valid && !entry_r[o_pick_idx].issued)
  else $error("rl_l2_pipe_replay: entry released twice");

  // Release order within a line. Each entry remembers which entries were
  // there when it arrived. An entry is released only when no older entry of
  // its line is left, or as a follower while every older entry of its line
  // is in flight and one of them is in P1.
  logic [DEPTH-1:0] arrived_before_r[DEPTH];
  logic [DEPTH-1:0] pick_older;
  logic [DEPTH-1:0] issued_vec;
  logic [DEPTH-1:0] p1_bit;
  logic             pick_in_order;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        arrived_before_r[idx] <= '0;
      end
    end else begin
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        if (enq && (alloc_idx == RQ_IDX_W'(idx))) begin
          arrived_before_r[idx] <= valid_vec & ~((retire ? DEPTH'(1) : '0) << i_upd_idx);
        end else if (retire) begin
          arrived_before_r[idx][i_upd_idx] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      pick_older[idx] = arrived_before_r[o_pick_idx][idx] && entry_r[idx].valid
                        && (laddr_r[idx] == laddr_r[o_pick_idx]);
      issued_vec[idx] = entry_r[idx].issued;
    end
    p1_bit        = DEPTH'(1) << i_p1_idx;
    pick_in_order = (pick_older == '0)
                    || (o_pick_follow && i_p1_valid && ((pick_older & ~issued_vec) == '0)
                        && ((pick_older & p1_bit) != '0));
  end

  a_pick_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_take |-> pick_in_order)
  else $error("rl_l2_pipe_replay: entry released ahead of an older entry of its line");

  // Turns. A claimed turn stays a ready chain head of its tile until it is
  // released, and while it is claimed no other entry of the tile is.
  logic [N_CU-1:0] claim_held;

  always_comb begin
    for (int unsigned cu = 0; cu < N_CU; cu++) begin
      claim_held[cu] = !claim_valid_r[cu]
                       || (head_ready[claim_idx_r[cu]] && (info_r[claim_idx_r[cu]].src == CU_W'(cu)));
    end
  end

  a_claim_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &claim_held)
  else $error("rl_l2_pipe_replay: claimed turn is not a ready chain head of its tile");

  a_claim_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pick_take && claim_valid_r[info_r[o_pick_idx].src]
    |-> o_pick_idx == claim_idx_r[info_r[o_pick_idx].src])
  else $error("rl_l2_pipe_replay: entry released while another of its tile holds the turn");

  // Progress. A tile's turns move toward every ready head, and each entry
  // released out of turn is followed by a claim, so a ready head is passed over
  // by at most two releases of its tile per queue entry.
  localparam int unsigned PASS_MAX = 2 * DEPTH + 1;
  localparam int unsigned PASS_W = $clog2(PASS_MAX + 2);

  logic [PASS_W-1:0] passed_r[DEPTH];
  logic [ DEPTH-1:0] pass_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        passed_r[idx] <= '0;
      end
    end else begin
      for (int unsigned idx = 0; idx < DEPTH; idx++) begin
        if (!head_ready[idx]) begin
          passed_r[idx] <= '0;
        end else if (i_pick_take && (o_pick_idx != RQ_IDX_W'(idx))
                     && (info_r[o_pick_idx].src == info_r[idx].src)
                     && (passed_r[idx] <= PASS_W'(PASS_MAX))) begin
          passed_r[idx] <= passed_r[idx] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned idx = 0; idx < DEPTH; idx++) begin
      pass_ok[idx] = passed_r[idx] <= PASS_W'(PASS_MAX);
    end
  end

  a_pass_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &pass_ok)
  else $error("rl_l2_pipe_replay: ready entry passed over beyond the bound");
`endif

endmodule
