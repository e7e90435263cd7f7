// MSHR file of an L1 tile. An entry tracks one line fetch: the sectors still
// pending, those made stale by a later write or flash invalidate, those that
// came back with an error, the way it holds and up to eight merged loads.
// Entries for one line form a chain on one way, and a younger entry is blocked
// until the one ahead of it retires. Once nothing is pending the merged loads
// replay one a cycle, and the entry retires when its last replay reads the array.
// The merge lists live in a register file that is read one cycle ahead with
// the next replay's entry and slot.
module rl_l1_mshr
  import rl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lookup by the request in P1
    input  logic [  LADDR_W-1:0] i_look_laddr,
    input  logic [ N_SECTOR-1:0] i_look_missing,
    output logic                 o_look_busy,
    output logic [ L1_WAY_W-1:0] o_look_way,
    output logic                 o_look_merge,
    output logic                 o_look_full,
    output logic [  L1_WAYS-1:0] o_look_reserved,
    output logic [L1_MSHR_W-1:0] o_look_idx,
    output logic                 o_free,
    output logic [L1_MSHR_W-1:0] o_free_idx,

    // Updates when P1 fires
    input logic                 i_alloc,
    input logic                 i_merge,
    input logic                 i_inval,
    input logic [   WARP_W-1:0] i_warp,
    input logic [    TAG_W-1:0] i_tag,
    input logic [ N_SECTOR-1:0] i_sectors,
    input logic [ L1_WAY_W-1:0] i_alloc_way,
    input logic                 i_retire,
    input logic [L1_MSHR_W-1:0] i_retire_idx,
    input logic                 i_flash,

    // Array writes by the fill stage
    input logic                 i_fill,
    input logic [L1_MSHR_W-1:0] i_fill_idx,
    input logic [ N_SECTOR-1:0] i_fill_sectors,
    input logic [ N_SECTOR-1:0] i_fill_err,

    // Entry state for the fill stage
    output logic [L1_MSHRS-1:0]               o_active,
    output logic [L1_MSHRS-1:0]               o_blocked,
    output logic [L1_MSHRS-1:0][L1_SET_W-1:0] o_set,
    output logic [L1_MSHRS-1:0][L1_WAY_W-1:0] o_way,
    output logic [L1_MSHRS-1:0][N_SECTOR-1:0] o_pending,
    output logic [L1_MSHRS-1:0][N_SECTOR-1:0] o_stale,

    // Next replay
    output logic                 o_rep_valid,
    output logic [L1_MSHR_W-1:0] o_rep_idx,
    output logic [   WARP_W-1:0] o_rep_warp,
    output logic [    TAG_W-1:0] o_rep_tag,
    output logic [ N_SECTOR-1:0] o_rep_sectors,
    output logic [ N_SECTOR-1:0] o_rep_err,
    output logic [  LADDR_W-1:0] o_rep_laddr,
    output logic [ L1_WAY_W-1:0] o_rep_way,
    output logic                 o_rep_last,
    input  logic                 i_rep_take
);

  localparam int unsigned N = L1_MSHRS;
  localparam int unsigned SLOT_W = $clog2(L1_MERGE);
  localparam int unsigned CNT_W = $clog2(L1_MERGE + 1);

  // Merge list rows hold up to four slots of one entry
  localparam int unsigned LANES = (L1_MERGE < 4) ? L1_MERGE : 4;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned LIST_W = WARP_W + TAG_W + N_SECTOR;
  localparam int unsigned LIST_ROW_W = LANES * LIST_W;
  localparam int unsigned LIST_DEPTH = N * L1_MERGE / LANES;
  localparam int unsigned LIST_ADDR_W = $clog2(LIST_DEPTH);

  typedef struct packed {
    logic [WARP_W-1:0]   warp;
    logic [TAG_W-1:0]    tag;
    logic [N_SECTOR-1:0] sectors;
  } list_t;

  // Entry state
  logic  [          N-1:0]                active_r;
  logic  [          N-1:0]                started_r;
  logic  [          N-1:0]                blocked_r;
  logic  [          N-1:0]                younger_r;
  logic  [          N-1:0][L1_MSHR_W-1:0] older_r;
  logic  [          N-1:0][  LADDR_W-1:0] laddr_r;
  logic  [          N-1:0][ L1_WAY_W-1:0] way_r;
  logic  [          N-1:0][ N_SECTOR-1:0] pending_r;
  logic  [          N-1:0][ N_SECTOR-1:0] stale_r;
  logic  [          N-1:0][ N_SECTOR-1:0] err_r;
  logic  [          N-1:0][    CNT_W-1:0] count_r;

  // Merge list register file
  logic                                   list_we;
  logic  [  L1_MSHR_W-1:0]                list_wentry;
  logic  [     SLOT_W-1:0]                list_wslot;
  logic  [LIST_ADDR_W-1:0]                list_waddr;
  list_t                                  list_wdata;
  logic  [ LIST_ROW_W-1:0]                list_wmask;
  logic                                   list_re;
  logic  [LIST_ADDR_W-1:0]                list_raddr;
  logic  [      LANES-1:0][   LIST_W-1:0] list_rdata;
  list_t                                  rep_list;

  // Lookup
  logic  [          N-1:0]                match;
  logic  [          N-1:0]                usable;
  logic  [          N-1:0]                room;
  logic  [          N-1:0]                tail;
  logic  [  L1_MSHR_W-1:0]                tail_idx;
  logic  [  L1_MSHR_W-1:0]                merge_idx;
  logic  [   L1_SET_W-1:0]                look_set;

  // Replay
  logic                                   rep_valid_r;
  logic  [  L1_MSHR_W-1:0]                rep_idx_r;
  logic  [     SLOT_W-1:0]                rep_slot_r;
  logic                                   rep_valid_nxt;
  logic  [  L1_MSHR_W-1:0]                rep_idx_nxt;
  logic  [     SLOT_W-1:0]                rep_slot_nxt;
  logic  [          N-1:0]                rep_ready;
  logic                                   rep_pick;
  logic  [  L1_MSHR_W-1:0]                rep_pick_idx;
  logic                                   rep_take_last;

  function automatic logic [L1_MSHR_W-1:0] first_of(input logic [N-1:0] vec);
    logic [L1_MSHR_W-1:0] idx;
    idx = '0;
    for (int unsigned k = N; k > 0; k--) begin
      if (vec[k-1]) begin
        idx = L1_MSHR_W'(k - 1);
      end
    end
    return idx;
  endfunction

  // Line match and merge candidates
  assign look_set = l1_set_of(i_look_laddr);

  always_comb begin
    o_look_reserved = '0;
    o_look_way      = '0;
    for (int unsigned k = 0; k < N; k++) begin
      match[k]  = active_r[k] && (laddr_r[k] == i_look_laddr);
      usable[k] = match[k] && ((i_look_missing & ~(pending_r[k] & ~stale_r[k])) == '0);
      room[k]   = usable[k] && (count_r[k] != CNT_W'(L1_MERGE));
      tail[k]   = match[k] && !younger_r[k];
      if (active_r[k] && l1_set_of(laddr_r[k]) == look_set) begin
        o_look_reserved[way_r[k]] = 1'b1;
      end
      if (tail[k]) begin
        o_look_way = o_look_way | way_r[k];
      end
    end
    tail_idx     = first_of(tail);
    merge_idx    = first_of(room);
    o_look_busy  = |match;
    o_look_merge = |room;
    o_look_full  = (|usable) && !(|room);
    o_look_idx   = merge_idx;
    o_free       = !(&active_r);
    o_free_idx   = first_of(~active_r);
  end

  // Replay pick
  always_comb begin
    for (int unsigned k = 0; k < N; k++) begin
      rep_ready[k] = active_r[k] && (pending_r[k] == '0) && !started_r[k];
    end
    rep_take_last = i_rep_take && (CNT_W'(rep_slot_r) + 1'b1 == count_r[rep_idx_r]);
    rep_pick      = (|rep_ready) && (!rep_valid_r || rep_take_last);
    rep_pick_idx  = first_of(rep_ready);
  end

  always_comb begin
    rep_valid_nxt = rep_valid_r;
    rep_idx_nxt   = rep_idx_r;
    rep_slot_nxt  = rep_slot_r;
    if (rep_pick) begin
      rep_valid_nxt = 1'b1;
      rep_idx_nxt   = rep_pick_idx;
      rep_slot_nxt  = '0;
    end else if (rep_take_last) begin
      rep_valid_nxt = 1'b0;
    end else if (i_rep_take) begin
      rep_slot_nxt = rep_slot_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_valid_r <= 1'b0;
      rep_idx_r   <= '0;
      rep_slot_r  <= '0;
    end else begin
      rep_valid_r <= rep_valid_nxt;
      rep_idx_r   <= rep_idx_nxt;
      rep_slot_r  <= rep_slot_nxt;
    end
  end

  // Merge lists. The slot the replay will offer next cycle is read now, so
  // its fields come straight from the register file. An entry that replays has
  // nothing pending and takes no merge, so no write meets the row being read.
  always_comb begin
    list_we     = i_alloc || i_merge;
    list_wentry = i_alloc ? o_free_idx : merge_idx;
    list_wslot  = i_alloc ? '0 : SLOT_W'(count_r[merge_idx]);
    list_waddr  = LIST_ADDR_W'({list_wentry, list_wslot} >> LANE_W);
    list_wdata  = '{warp: i_warp, tag: i_tag, sectors: i_sectors};
    list_wmask  = LIST_ROW_W'({LIST_W{1'b1}}) << (LIST_W * list_wslot[LANE_W-1:0]);
    list_re     = rep_valid_nxt;
    list_raddr  = LIST_ADDR_W'({rep_idx_nxt, rep_slot_nxt} >> LANE_W);
  end

  rl_ram_1r1w #(
      .DEPTH(LIST_DEPTH),
      .WIDTH(LIST_ROW_W)
  ) u_list (
      .i_clk  (i_clk),
      .i_re   (list_re),
      .i_raddr(list_raddr),
      .o_rdata(list_rdata),
      .i_we   (list_we),
      .i_waddr(list_waddr),
      .i_wdata({LANES{list_wdata}}),
      .i_wmask(list_wmask)
  );

  assign rep_list      = list_rdata[rep_slot_r[LANE_W-1:0]];

  assign o_rep_valid   = rep_valid_r;
  assign o_rep_idx     = rep_idx_r;
  assign o_rep_warp    = rep_list.warp;
  assign o_rep_tag     = rep_list.tag;
  assign o_rep_sectors = rep_list.sectors;
  assign o_rep_err     = err_r[rep_idx_r] & rep_list.sectors;
  assign o_rep_laddr   = laddr_r[rep_idx_r];
  assign o_rep_way     = way_r[rep_idx_r];
  assign o_rep_last    = CNT_W'(rep_slot_r) + 1'b1 == count_r[rep_idx_r];

  // Control state of every entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      started_r <= '0;
      blocked_r <= '0;
      younger_r <= '0;
      pending_r <= '0;
      stale_r   <= '0;
      err_r     <= '0;
      count_r   <= '0;
    end else begin
      for (int unsigned k = 0; k < N; k++) begin
        // Stale marks and fill progress
        if (i_flash) begin
          stale_r[k] <= stale_r[k] | pending_r[k];
        end else if (i_inval && match[k]) begin
          stale_r[k] <= stale_r[k] | (pending_r[k] & i_sectors);
        end
        if (i_fill && i_fill_idx == L1_MSHR_W'(k)) begin
          pending_r[k] <= pending_r[k] & ~i_fill_sectors;
          err_r[k]     <= err_r[k] | i_fill_err;
        end

        // Chain release when the entry ahead retires
        if (i_retire && older_r[k] == i_retire_idx) begin
          blocked_r[k] <= 1'b0;
        end
        if (i_alloc && o_look_busy && tail_idx == L1_MSHR_W'(k)) begin
          younger_r[k] <= 1'b1;
        end

        if (i_merge && merge_idx == L1_MSHR_W'(k)) begin
          count_r[k] <= count_r[k] + 1'b1;
        end
        if (rep_pick && rep_pick_idx == L1_MSHR_W'(k)) begin
          started_r[k] <= 1'b1;
        end
        if (i_retire && i_retire_idx == L1_MSHR_W'(k)) begin
          active_r[k] <= 1'b0;
        end

        // New entry
        if (i_alloc && o_free_idx == L1_MSHR_W'(k)) begin
          active_r[k]  <= 1'b1;
          started_r[k] <= 1'b0;
          blocked_r[k] <= o_look_busy;
          younger_r[k] <= 1'b0;
          pending_r[k] <= i_look_missing;
          stale_r[k]   <= i_flash ? i_look_missing : '0;
          err_r[k]     <= '0;
          count_r[k]   <= CNT_W'(1);
        end
      end
    end
  end

  // Entry payload, not reset
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      laddr_r[o_free_idx] <= i_look_laddr;
      way_r[o_free_idx]   <= i_alloc_way;
      older_r[o_free_idx] <= tail_idx;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < N; k++) begin
      o_set[k] = l1_set_of(laddr_r[k]);
    end
  end

  assign o_active  = active_r;
  assign o_blocked = blocked_r;
  assign o_way     = way_r;
  assign o_pending = pending_r;
  assign o_stale   = stale_r;

`ifndef SYNTHESIS
  for (genvar k = 0; k < N; k++) begin : g_check
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r[k] |-> count_r[k] != '0 && count_r[k] <= CNT_W'(L1_MERGE))
    else $error("rl_l1_mshr: merge count out of range");

    a_replay_after_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r[k] && active_r[k] |-> pending_r[k] == '0)
    else $error("rl_l1_mshr: replaying while sectors are pending");

    // Any other holder of the written row must be queued behind the writer
    a_write_owner :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill && i_fill_idx != L1_MSHR_W'(k) && active_r[k]
      && o_set[k] == o_set[i_fill_idx] && way_r[k] == way_r[i_fill_idx] |-> blocked_r[k])
    else $error("rl_l1_mshr: write into a way reserved by another MSHR");
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free && !i_merge)
  else $error("rl_l1_mshr: allocation without a free entry");

  a_alloc_fetches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> i_look_missing != '0)
  else $error("rl_l1_mshr: allocation with nothing to fetch");

  a_merge_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_merge |-> o_look_merge)
  else $error("rl_l1_mshr: merge into a full or unusable entry");

  a_fill_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill |-> active_r[i_fill_idx] && !blocked_r[i_fill_idx]
           && (i_fill_sectors & ~pending_r[i_fill_idx]) == '0)
  else $error("rl_l1_mshr: fill for a sector that is not pending");

  a_one_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tail) && (o_look_busy == |tail))
  else $error("rl_l1_mshr: line chain without exactly one youngest entry");

  a_chain_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc && o_look_busy |-> i_alloc_way == o_look_way)
  else $error("rl_l1_mshr: younger entry on a different way");

  a_retire_replayed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retire |-> active_r[i_retire_idx] && started_r[i_retire_idx])
  else $error("rl_l1_mshr: retiring an entry that has not replayed");

  a_list_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    list_we && list_re |-> list_wentry != rep_idx_nxt)
  else $error("rl_l1_mshr: merge list written in the entry being replayed");

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rep_take |-> rep_valid_r)
  else $error("rl_l1_mshr: replay taken while none is offered");

  // Shadow of every entry for the fill and answer checks: the sectors
  // invalidated since allocation, and the loads placed and replayed, kept
  // apart from the entry's own count and merge list
  logic  [N-1:0][N_SECTOR-1:0] inval_seen_r;
  logic  [N-1:0][   CNT_W-1:0] placed_r;
  list_t                       placed_load_r[N][L1_MERGE];
  logic  [N-1:0][L1_MERGE-1:0] replayed_r;
  logic  [L1_MERGE-1:0]        rep_match;
  logic  [L1_MERGE-1:0]        rep_first;
  logic  [L1_MERGE-1:0]        retire_left;
  list_t                       rep_load;

  assign rep_load = '{warp: o_rep_warp, tag: o_rep_tag, sectors: o_rep_sectors};

  always_comb begin
    for (int unsigned slot = 0; slot < L1_MERGE; slot++) begin
      rep_match[slot] = (CNT_W'(slot) < placed_r[rep_idx_r]) && !replayed_r[rep_idx_r][slot]
                        && (placed_load_r[rep_idx_r][slot] == rep_load);
      retire_left[slot] = (CNT_W'(slot) < placed_r[i_retire_idx])
                          && !replayed_r[i_retire_idx][slot];
    end
    rep_first = rep_match & ~(rep_match - 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inval_seen_r <= '0;
      placed_r     <= '0;
      replayed_r   <= '0;
    end else begin
      for (int unsigned k = 0; k < N; k++) begin
        if (i_flash) begin
          inval_seen_r[k] <= '1;
        end else if (i_inval && match[k]) begin
          inval_seen_r[k] <= inval_seen_r[k] | i_sectors;
        end
        if (i_merge && (merge_idx == L1_MSHR_W'(k))) begin
          placed_r[k] <= placed_r[k] + 1'b1;
        end
        if (i_rep_take && (rep_idx_r == L1_MSHR_W'(k))) begin
          replayed_r[k] <= replayed_r[k] | rep_first;
        end
        if (i_alloc && (o_free_idx == L1_MSHR_W'(k))) begin
          inval_seen_r[k] <= i_flash ? '1 : '0;
          placed_r[k]     <= CNT_W'(1);
          replayed_r[k]   <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      placed_load_r[o_free_idx][0] <= list_wdata;
    end else if (i_merge && (placed_r[merge_idx] < CNT_W'(L1_MERGE))) begin
      placed_load_r[merge_idx][SLOT_W'(placed_r[merge_idx])] <= list_wdata;
    end
  end

  // A fill installs the sectors it writes that are neither stale nor in
  // error, and none of them may have been invalidated since allocation
  a_fill_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill |-> (i_fill_sectors & ~i_fill_err & ~stale_r[i_fill_idx]
                & inval_seen_r[i_fill_idx]) == '0)
  else $error("rl_l1_mshr: fill would install a sector invalidated after allocation");

  a_merge_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_merge |-> placed_r[merge_idx] < CNT_W'(L1_MERGE))
  else $error("rl_l1_mshr: more merged loads than merge slots");

  a_answer_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rep_take |-> (rep_match != '0) && (o_rep_laddr == laddr_r[rep_idx_r]))
  else $error("rl_l1_mshr: replay of a load that was not merged or was already answered");

  a_retire_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> (retire_left == '0))
  else $error("rl_l1_mshr: entry retired with a merged load unanswered");
`endif


  // Size set checks
  if (L1_MERGE < 2 || L1_MERGE % LANES != 0) begin : g_bad_merge
    $error("rl_l1_mshr: merge slots must fill whole list rows");
  end

endmodule
