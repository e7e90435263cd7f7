// Front of the L2 bank pipeline (P0 and P1). P0 keeps the response credits of
// every tile, picks a fill, a write-through acknowledgment, a scrub pass, a
// replay or a crossbar request, and reserves its response beats and array
// slots. P1 compares the tag row read for it, decodes the host window and
// flags the older passes that share its set or its line.
module rl_l2_pipe_front
  import rl_pkg::*;
  import rl_l2_pipe_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_init_done,
    // Response credits
    input  logic      [     N_CU-1:0] i_rsp_credit,
    output logic      [     N_CU-1:0] o_rsp_room,
    output logic      [     N_CU-1:0] o_credit_one,
    output logic      [     N_CU-1:0] o_credit_two,
    // Fill, replay and crossbar candidates
    input  logic                      i_fill_valid,
    // Window, generation and data of a fill are not needed before P2
    /* verilator lint_off UNUSEDSIGNAL */
    input  l2_fill_t                  i_fill,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_replay_valid,
    input  logic      [ RQ_IDX_W-1:0] i_replay_idx,
    input  l2_desc_t                  i_replay_desc,
    input  logic                      i_replay_err,
    input  logic                      i_replay_follow,
    output logic                      o_replay_take,
    input  logic                      i_input_valid,
    input  l2_desc_t                  i_input_desc,
    output logic                      o_input_take,
    input  logic                      i_ack_valid,
    input  logic      [     CU_W-1:0] i_ack_dst,
    // Sweeps of the scrubber
    input  logic                      i_sweep_start,
    input  logic                      i_scrub_urgent,
    output logic                      o_sweep_active,
    output logic                      o_sweep_done,
    // Slots held by the passes ahead
    output logic      [ N_SECTOR-1:0] o_busy_cols,
    output logic                      o_busy_bv,
    output logic                      o_busy_rsp,
    // Pass issued at P0
    output l2_issue_t                 o_issue,
    // Older passes, of which only the line, kind and reservations are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  l2_issue_t                 i_p1,
    input  l2_issue_t                 i_p2,
    input  l2_pass_t                  i_p3,
    input  l2_pass_t                  i_p4,
    input  l2_pass_t                  i_p5,
    /* verilator lint_on UNUSEDSIGNAL */
    // Tag compare at P1
    input  logic      [TAG_ROW_W-1:0] i_tag_row,
    output l2_way_t                   o_p1_ways      [L2_WAYS],
    output logic      [  L2_WAYS-1:0] o_p1_tag_match,
    output logic      [  N_OLDER-1:0] o_p1_same_set,
    output logic      [  N_OLDER-1:0] o_p1_same_line,
    // Host window decode at P1
    input  logic      [  LADDR_W-1:0] i_window_base,
    input  logic      [  LADDR_W-1:0] i_window_limit,
    input  logic                      i_window_enable,
    output logic                      o_p1_window
);

  // Credits toward each tile's response queue
  logic      [XRSP_CNT_W-1:0] credit_r        [   N_CU];
  logic      [      N_CU-1:0] credit_one;
  logic      [      N_CU-1:0] credit_two;

  // P0
  logic                       fill_busy;
  l2_resv_t                   fill_resv;
  l2_resv_t                   in_resv;
  logic                       in_chain;
  logic      [  N_SECTOR-1:0] busy_cols;
  logic                       busy_bv;
  logic                       busy_rsp;
  logic                       fill_go;
  logic                       replay_go;
  logic                       input_go;
  logic                       ack_busy;
  logic                       ack_go;
  logic                       scrub_want;
  logic                       scrub_urgent_go;
  logic                       scrub_idle_go;
  l2_issue_t                  issue;

  // Scrubber
  logic                       sweep_active_r;
  logic                       sweep_issued_r;
  logic      [  L2_SET_W-1:0] scrub_set_r;

  // P1
  l2_way_t                    p1_ways         [L2_WAYS];
  logic      [   L2_WAYS-1:0] p1_tag_match;
  logic      [   N_OLDER-1:0] p1_same_set;
  logic      [   N_OLDER-1:0] p1_same_line;

  // Response credits
  always_comb begin
    for (int unsigned cu = 0; cu < N_CU; cu++) begin
      credit_one[cu] = credit_r[cu] >= XRSP_CNT_W'(1);
      credit_two[cu] = credit_r[cu] >= XRSP_CNT_W'(2);
    end
  end

  assign o_rsp_room   = credit_two;
  assign o_credit_one = credit_one;
  assign o_credit_two = credit_two;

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
        if (i_p3.valid && (i_p3.act != ACT_FILL) && (i_p3.desc.src == CU_W'(cu))) begin
          given = given + XRSP_CNT_W'(i_p3.credit_ret);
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
    in_resv           = resv_of(i_input_desc.hdr.op, i_input_desc.hdr.sectors, 1'b0);
    if (in_chain) begin
      in_resv.rd_cols = '0;
    end
  end

  // An atomic right behind one on the same word will take its old value from
  // the ALU register, so it reserves no read and can follow the write of the
  // atomic two ahead. If the one ahead does not complete, P2 replays this one.
  assign in_chain = i_p1.valid && !i_p1.fill && !i_p1.qerr
                    && (i_p1.desc.hdr.laddr == i_input_desc.hdr.laddr) && same_word(
      i_p1.desc, i_input_desc
  );

  // A P3 read may not meet the P5 write of the pass two ahead, and a first
  // response beat may not meet the second beat of the pass one ahead
  assign busy_cols = i_p2.valid ? i_p2.resv.wr_cols : '0;
  assign busy_bv = i_p2.valid && i_p2.resv.wr_bv;
  assign busy_rsp = i_p1.valid && (i_p1.resv.beats == 2'd2);

  assign o_busy_cols = busy_cols;
  assign o_busy_bv = busy_bv;
  assign o_busy_rsp = busy_rsp;

  function automatic logic slot_free(input logic [N_SECTOR-1:0] rd_cols, input logic rd_bv,
                                     input logic [1:0] beats, input logic [N_SECTOR-1:0] cols,
                                     input logic bv, input logic rsp);
    return ((rd_cols & cols) == '0) && !(rd_bv && bv) && !(rsp && (beats != '0));
  endfunction

  assign fill_busy = (i_p1.valid && i_p1.fill) || (i_p2.valid && i_p2.fill)
                     || (i_p3.valid && (i_p3.act == ACT_FILL))
                     || (i_p4.valid && (i_p4.act == ACT_FILL));

  // One acknowledgment pass at a time, because P4 answers from the head of
  // the write-through unit and takes it there
  assign ack_busy = i_p1.ack || i_p2.ack || (i_p3.valid && (i_p3.act == ACT_ACK))
                    || (i_p4.valid && (i_p4.act == ACT_ACK));

  assign scrub_want = sweep_active_r && !sweep_issued_r;

  // Fills, then acknowledgments, then an urgent scrubber, then replays, then
  // crossbar requests. A scrubber that is not urgent takes what is left.
  always_comb begin
    logic in_credit;
    in_credit = (in_resv.beats == 2'd2) ? credit_two[i_input_desc.src] : credit_one[i_input_desc.src];
    fill_go = i_init_done && i_fill_valid && !fill_busy && slot_free(
        fill_resv.rd_cols, fill_resv.rd_bv, fill_resv.beats, busy_cols, busy_bv, busy_rsp);
    ack_go = i_init_done && !fill_go && i_ack_valid && !ack_busy && credit_one[i_ack_dst]
             && !busy_rsp;
    scrub_urgent_go = i_init_done && !fill_go && !ack_go && scrub_want && i_scrub_urgent;
    replay_go = i_init_done && !fill_go && !ack_go && !scrub_urgent_go && i_replay_valid;
    input_go = i_init_done && !fill_go && !ack_go && !scrub_urgent_go && !replay_go
               && i_input_valid && in_credit && slot_free(
        in_resv.rd_cols, in_resv.rd_bv, in_resv.beats, busy_cols, busy_bv, busy_rsp);
    scrub_idle_go = i_init_done && !fill_go && !ack_go && !scrub_urgent_go && !replay_go
                    && !input_go && scrub_want;
  end

  assign o_replay_take = replay_go;
  assign o_input_take  = input_go;

  always_comb begin
    issue       = '0;
    issue.valid = fill_go || ack_go || scrub_urgent_go || replay_go || input_go || scrub_idle_go;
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
    end else if (ack_go) begin
      issue.ack        = 1'b1;
      issue.desc.src   = i_ack_dst;
      issue.resv.beats = 2'd1;
    end else if (scrub_urgent_go || scrub_idle_go) begin
      issue.scrub          = 1'b1;
      issue.desc.hdr.laddr = LADDR_W'(scrub_set_r) << BANK_W;
    end else if (replay_go) begin
      issue.queued = 1'b1;
      issue.qidx   = i_replay_idx;
      issue.qerr   = i_replay_err;
      issue.desc   = i_replay_desc;
      issue.follow = i_replay_follow;
      issue.resv   = resv_of(i_replay_desc.hdr.op, i_replay_desc.hdr.sectors, i_replay_err);
      if (i_replay_follow) begin
        issue.resv.rd_cols = '0;
      end
    end else begin
      issue.desc = i_input_desc;
      issue.resv = in_resv;
    end
  end

  // Scrubber: one pass per set, sets in order. The sweep ends once the pass
  // of the last set has written its tags.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_active_r <= 1'b0;
      sweep_issued_r <= 1'b0;
      scrub_set_r    <= '0;
    end else if (i_sweep_start) begin
      sweep_active_r <= 1'b1;
      sweep_issued_r <= 1'b0;
      scrub_set_r    <= '0;
    end else begin
      if (scrub_urgent_go || scrub_idle_go) begin
        scrub_set_r <= scrub_set_r + 1'b1;
        if (scrub_set_r == L2_SET_W'(L2_SETS - 1)) begin
          sweep_issued_r <= 1'b1;
        end
      end
      if (o_sweep_done) begin
        sweep_active_r <= 1'b0;
      end
    end
  end

  assign o_sweep_active = sweep_active_r;
  assign o_sweep_done   = sweep_active_r && sweep_issued_r && i_p5.valid && (i_p5.act == ACT_SCRUB)
                          && (l2_set_of(
      i_p5.desc.hdr.laddr
  ) == L2_SET_W'(L2_SETS - 1));

  // P1: tag compare and window decode
  always_comb begin
    for (int unsigned way = 0; way < L2_WAYS; way++) begin
      p1_ways[way]      = i_tag_row[way*WAY_STATE_W+:WAY_STATE_W];
      p1_tag_match[way] = p1_ways[way].tag == l2_tag_of(i_p1.desc.hdr.laddr);
    end
  end

  assign o_p1_window = i_window_enable && (i_p1.desc.hdr.laddr >= i_window_base)
                       && (i_p1.desc.hdr.laddr <= i_window_limit);

  // Which older passes share the set or the line when this one reaches P2
  always_comb begin
    logic [LADDR_W-1:0] laddr;
    logic [LADDR_W-1:0] older [N_OLDER];
    laddr         = i_p1.desc.hdr.laddr;
    older[OLD_P6] = i_p5.desc.hdr.laddr;
    older[OLD_P5] = i_p4.desc.hdr.laddr;
    older[OLD_P4] = i_p3.desc.hdr.laddr;
    older[OLD_P3] = i_p2.desc.hdr.laddr;
    for (int unsigned stage = 0; stage < N_OLDER; stage++) begin
      p1_same_set[stage]  = l2_set_of(older[stage]) == l2_set_of(laddr);
      p1_same_line[stage] = older[stage] == laddr;
    end
  end

  assign o_issue        = issue;
  assign o_p1_ways      = p1_ways;
  assign o_p1_tag_match = p1_tag_match;
  assign o_p1_same_set  = p1_same_set;
  assign o_p1_same_line = p1_same_line;

`ifndef SYNTHESIS
  logic [N_CU-1:0] credit_range_ok;

  always_comb begin
    for (int unsigned cu = 0; cu < N_CU; cu++) begin
      credit_range_ok[cu] = credit_r[cu] <= XRSP_CNT_W'(XRSP_DEPTH);
    end
  end

  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &credit_range_ok)
  else $error("rl_l2_pipe_front: response credits out of range");

  a_credit_covers_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue.valid && !issue.fill |-> credit_r[issue.desc.src] >= XRSP_CNT_W'(issue.resv.beats))
  else $error("rl_l2_pipe_front: request issued without response credits");

  a_one_pass_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {fill_go, ack_go, scrub_urgent_go, replay_go, input_go, scrub_idle_go}
  ))
  else $error("rl_l2_pipe_front: two passes issued in one cycle");

  a_ack_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_go |-> credit_r[i_ack_dst] != '0)
  else $error("rl_l2_pipe_front: acknowledgment issued without a response credit");

  a_no_issue_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !issue.valid)
  else $error("rl_l2_pipe_front: pass issued during the tag walk");
`endif

endmodule
