// Load ordering of one tile by crossbar grant. Every request the tile queues
// for a bank gets the next position of that bank, and the bank's grants count
// up to it. Per warp and bank we keep the position of the warp's last load not
// yet granted, a copy of those positions for a parked release, and per MSHR
// the position of its fetch, so a load that merges can take it over. P1 events
// are registered once before they update the records.
module rl_scope_order
  import rl_pkg::*;
#(
    parameter int unsigned POS_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    // Last beat of a request into the tile's crossbar queue
    input logic              i_push,
    input logic [BANK_W-1:0] i_push_bank,

    // Loads leaving P1, all of them to the pushed bank
    input logic                 i_load_queued,
    input logic                 i_load_merged,
    input logic [   WARP_W-1:0] i_load_warp,
    input logic                 i_alloc,
    input logic [L1_MSHR_W-1:0] i_alloc_idx,
    input logic [L1_MSHR_W-1:0] i_merge_idx,

    input logic [N_BANK-1:0] i_grant,

    // Copy of a warp's positions for its parked release
    input logic              i_snap,
    input logic [WARP_W-1:0] i_snap_warp,

    // A load event still in the input register
    output logic              o_event_busy,
    output logic [WARP_W-1:0] o_event_warp,

    output logic [N_WARP-1:0] o_loads_clear,
    output logic [N_WARP-1:0] o_snap_clear
);

  typedef logic [POS_W-1:0] pos_t;

  // P1 events, one cycle late
  logic                             push_r;
  logic [   BANK_W-1:0]             bank_r;
  logic                             queued_r;
  logic                             merged_r;
  logic [   WARP_W-1:0]             warp_r;
  logic                             alloc_r;
  logic [L1_MSHR_W-1:0]             alloc_idx_r;
  logic [L1_MSHR_W-1:0]             merge_idx_r;

  // Queue counters
  pos_t [   N_BANK-1:0]             enq_r;
  pos_t [   N_BANK-1:0]             grant_r;
  pos_t [   N_BANK-1:0]             grant_pos;
  pos_t                             new_pos;

  // Positions of MSHR fetches
  logic [ L1_MSHRS-1:0]             fetch_pending_r;
  logic [ L1_MSHRS-1:0]             fetch_pending_nxt;
  pos_t [ L1_MSHRS-1:0]             fetch_pos_r;
  logic [ L1_MSHRS-1:0][BANK_W-1:0] fetch_bank_r;
  logic                             merge_pending;
  pos_t                             merge_pos;

  // Per warp and bank
  logic [   N_WARP-1:0][N_BANK-1:0] last_valid_r;
  logic [   N_WARP-1:0][N_BANK-1:0] last_valid_nxt;
  logic [   N_WARP-1:0][N_BANK-1:0] last_left;
  pos_t [   N_WARP-1:0][N_BANK-1:0] last_pos_r;
  pos_t [   N_WARP-1:0][N_BANK-1:0] last_pos_nxt;
  logic [   N_WARP-1:0][N_BANK-1:0] snap_valid_r;
  logic [   N_WARP-1:0][N_BANK-1:0] snap_valid_nxt;
  pos_t [   N_WARP-1:0][N_BANK-1:0] snap_pos_r;
  logic                             record_valid;
  pos_t                             record_pos;
  logic                             take_merge;

  function automatic logic granted_now(input logic [N_BANK-1:0] grant, input pos_t [N_BANK-1:0] at,
                                       input logic [BANK_W-1:0] bank, input pos_t pos);
    return grant[bank] && (pos == at[bank]);
  endfunction

  // Positions in flight never span half the counter range
  function automatic logic younger(input pos_t pos, input pos_t than);
    pos_t diff;
    diff = pos - than;
    return (diff != '0) && !diff[POS_W-1];
  endfunction

  // The merge decision hangs off the P1 MSHR lookup, so we take the events
  // one cycle late to keep it off the P1 path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r   <= 1'b0;
      queued_r <= 1'b0;
      merged_r <= 1'b0;
      alloc_r  <= 1'b0;
    end else begin
      push_r   <= i_push;
      queued_r <= i_load_queued;
      merged_r <= i_load_merged;
      alloc_r  <= i_alloc;
    end
  end

  always_ff @(posedge i_clk) begin
    bank_r      <= i_push_bank;
    warp_r      <= i_load_warp;
    alloc_idx_r <= i_alloc_idx;
    merge_idx_r <= i_merge_idx;
  end

  assign o_event_busy = queued_r || merged_r;
  assign o_event_warp = warp_r;

  // Counters
  always_comb begin
    new_pos = enq_r[bank_r] + 1'b1;
    for (int unsigned bank = 0; bank < N_BANK; bank++) begin
      grant_pos[bank] = grant_r[bank] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_r   <= '0;
      grant_r <= '0;
    end else begin
      if (push_r) begin
        enq_r[bank_r] <= new_pos;
      end
      for (int unsigned bank = 0; bank < N_BANK; bank++) begin
        if (i_grant[bank]) begin
          grant_r[bank] <= grant_pos[bank];
        end
      end
    end
  end

  // MSHR fetch positions
  always_comb begin
    merge_pending = fetch_pending_r[merge_idx_r] &&
        !granted_now(i_grant, grant_pos, fetch_bank_r[merge_idx_r], fetch_pos_r[merge_idx_r]);
    merge_pos = fetch_pos_r[merge_idx_r];
    for (int unsigned k = 0; k < L1_MSHRS; k++) begin
      fetch_pending_nxt[k] = fetch_pending_r[k] &&
          !granted_now(i_grant, grant_pos, fetch_bank_r[k], fetch_pos_r[k]);
      if (alloc_r && alloc_idx_r == L1_MSHR_W'(k)) begin
        fetch_pending_nxt[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_pending_r <= '0;
    end else begin
      fetch_pending_r <= fetch_pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_r) begin
      fetch_pos_r[alloc_idx_r]  <= new_pos;
      fetch_bank_r[alloc_idx_r] <= bank_r;
    end
  end

  // A merge takes the fetch's position only when it is younger than the record
  always_comb begin
    record_valid = last_valid_r[warp_r][bank_r];
    record_pos   = last_pos_r[warp_r][bank_r];
    take_merge   = merged_r && merge_pending && (!record_valid || younger(merge_pos, record_pos));
  end

  // Records and snapshots, each cleared by the grant of its position
  always_comb begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      for (int unsigned bank = 0; bank < N_BANK; bank++) begin
        last_left[warp][bank] = last_valid_r[warp][bank] &&
            !granted_now(i_grant, grant_pos, BANK_W'(bank), last_pos_r[warp][bank]);
        last_pos_nxt[warp][bank] = last_pos_r[warp][bank];
        last_valid_nxt[warp][bank] = last_left[warp][bank];
        if (warp_r == WARP_W'(warp) && bank_r == BANK_W'(bank)) begin
          if (queued_r) begin
            last_pos_nxt[warp][bank]   = new_pos;
            last_valid_nxt[warp][bank] = 1'b1;
          end else if (take_merge) begin
            last_pos_nxt[warp][bank]   = merge_pos;
            last_valid_nxt[warp][bank] = 1'b1;
          end
        end

        snap_valid_nxt[warp][bank] = snap_valid_r[warp][bank] &&
            !granted_now(i_grant, grant_pos, BANK_W'(bank), snap_pos_r[warp][bank]);
        if (i_snap && i_snap_warp == WARP_W'(warp)) begin
          snap_valid_nxt[warp][bank] = last_left[warp][bank];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= '0;
      snap_valid_r <= '0;
    end else begin
      last_valid_r <= last_valid_nxt;
      snap_valid_r <= snap_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    last_pos_r <= last_pos_nxt;
    if (i_snap) begin
      snap_pos_r[i_snap_warp] <= last_pos_r[i_snap_warp];
    end
  end

  always_comb begin
    for (int unsigned warp = 0; warp < N_WARP; warp++) begin
      o_loads_clear[warp] = (last_valid_r[warp] == '0);
      o_snap_clear[warp]  = (snap_valid_r[warp] == '0);
    end
  end

`ifndef SYNTHESIS
  logic [N_BANK-1:0] grant_behind;
  logic [N_BANK-1:0] outstanding;

  always_comb begin
    for (int unsigned bank = 0; bank < N_BANK; bank++) begin
      grant_behind[bank] = (enq_r[bank] - grant_r[bank]) < pos_t'(1 << (POS_W - 1));
      outstanding[bank]  = (enq_r[bank] != grant_r[bank]);
    end
  end

  a_grant_behind_enqueue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &grant_behind)
  else $error("rl_scope_order: queued requests span half the position range");

  a_grant_of_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant & ~outstanding) == '0)
  else $error("rl_scope_order: grant with no request of this tile queued");

  a_load_is_pushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_queued |-> i_push)
  else $error("rl_scope_order: load queued without a crossbar push");

  a_alloc_is_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> i_load_queued)
  else $error("rl_scope_order: MSHR allocated without a queued fetch");

  a_one_load_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load_queued && i_load_merged))
  else $error("rl_scope_order: load both queued and merged");

  // The snapshot is taken only while no load of its warp is in P1
  a_snap_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snap && o_event_busy |-> warp_r != i_snap_warp)
  else $error("rl_scope_order: snapshot taken while its warp records a load");
`endif

endmodule
