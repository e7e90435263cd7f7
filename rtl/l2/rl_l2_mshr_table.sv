// L2 MSHR entry table: the line and burst state of the 32 MSHRs. The
// pipeline looks lines up here, allocates, merges and releases entries, and
// the read side and fill storage report AR issues, R beats and fill
// hand-overs, which every entry applies to its own state. The table asks for
// AR slots on either port and for fill read-out.
module rl_l2_mshr_table
  import rl_pkg::*;
  import rl_l2_mshr_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_live,
    input  logic        [  LADDR_W-1:0] i_lookup_laddr,
    output logic                        o_lookup_hit,
    output logic        [L2_MSHR_W-1:0] o_lookup_idx,
    output logic        [ N_SECTOR-1:0] o_lookup_sectors,
    output logic                        o_lookup_merge_ok,
    output logic        [  L2_WAYS-1:0] o_lookup_held_ways,
    output logic                        o_free,
    output logic        [L2_MSHR_W-1:0] o_free_idx,
    input  logic                        i_alloc_valid,
    // The write-back bit is for the write-back buffer, and only an assertion reads it here
    /* verilator lint_off UNUSEDSIGNAL */
    input  l2_alloc_t                   i_alloc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        i_merge_valid,
    input  logic        [L2_MSHR_W-1:0] i_merge_idx,
    input  logic        [ N_SECTOR-1:0] i_merge_sectors,
    input  logic                        i_fill_done_valid,
    input  logic        [L2_MSHR_W-1:0] i_fill_done_idx,
    output logic        [    N_GEN-1:0] o_gen_held,
    output logic                        o_window_busy,
    output mshr_line_t                  o_line            [L2_MSHRS],
    output logic        [ N_SECTOR-1:0] o_sectors         [L2_MSHRS],
    output logic        [ N_SECTOR-1:0] o_err             [L2_MSHRS],
    output logic        [ N_SECTOR-1:0] o_pend_span       [L2_MSHRS],
    output sector_idx_t                 o_beat_sector     [L2_MSHRS],
    output logic        [ L2_MSHRS-1:0] o_ar_req,
    output logic        [ L2_MSHRS-1:0] o_host_ar_req,
    input  logic                        i_ar_load,
    input  logic        [ L2_MSHRS-1:0] i_ar_grant,
    input  sector_idx_t                 i_ar_first,
    input  sector_idx_t                 i_ar_last,
    input  logic                        i_host_ar_load,
    input  logic        [ L2_MSHRS-1:0] i_host_ar_grant,
    input  sector_idx_t                 i_host_ar_first,
    input  sector_idx_t                 i_host_ar_last,
    input  logic        [ L2_MSHRS-1:0] i_beat_hit,
    input  logic                        i_beat_last,
    input  logic                        i_beat_err,
    output logic        [ L2_MSHRS-1:0] o_fill_req,
    input  logic                        i_fill_go,
    input  logic        [ L2_MSHRS-1:0] i_fill_grant,
    input  logic                        i_fill_abort,
    input  logic        [L2_MSHR_W-1:0] i_fill_abort_idx,
    input  logic                        i_fill_accept,
    input  logic        [L2_MSHR_W-1:0] i_fill_accept_idx
);

  localparam int unsigned BURSTS_W = 2;
  localparam logic [BURSTS_W-1:0] MAX_BURSTS = 2'd2;

  // At most two bursts are open per MSHR, and the second one returns behind
  // the head burst because both use the same ID.
  typedef struct packed {
    logic                valid;
    logic [N_SECTOR-1:0] sectors;
    logic                pend;
    logic [N_SECTOR-1:0] pend_span;
    logic [BURSTS_W-1:0] bursts;
    sector_idx_t         beat_sector;
    sector_idx_t         head_last;
    sector_idx_t         next_first;
    sector_idx_t         next_last;
    logic [N_SECTOR-1:0] err;
    logic                merge_ok;
    logic                busy;
    logic                handed;
  } mshr_state_t;

  mshr_line_t                 line_r       [L2_MSHRS];
  mshr_state_t                state_r      [L2_MSHRS];
  mshr_state_t                state_nxt    [L2_MSHRS];
  logic        [L2_MSHRS-1:0] valid;
  logic        [L2_MSHRS-1:0] lookup_match;
  logic        [L2_MSHRS-1:0] set_match;
  logic                       mshr_alloc;
  logic        [L2_MSHRS-1:0] alloc_hit;
  logic        [L2_MSHRS-1:0] window_entry;

  // Lookup against registered MSHR state
  always_comb begin
    o_lookup_idx       = '0;
    o_lookup_sectors   = '0;
    o_lookup_merge_ok  = 1'b0;
    o_lookup_held_ways = '0;
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      valid[entry] = state_r[entry].valid;
      lookup_match[entry] = valid[entry] && (line_r[entry].laddr == i_lookup_laddr);
      set_match[entry] = valid[entry] &&
          (l2_set_of(line_r[entry].laddr) == l2_set_of(i_lookup_laddr));
      if (lookup_match[entry]) begin
        o_lookup_idx |= L2_MSHR_W'(entry);
        o_lookup_sectors |= state_r[entry].sectors;
        o_lookup_merge_ok |= state_r[entry].merge_ok;
      end
      if (set_match[entry]) begin
        o_lookup_held_ways |= L2_WAYS'(1) << line_r[entry].way;
      end
    end
  end

  assign o_lookup_hit = |lookup_match;

  // Free entry for the next allocation
  always_comb begin
    o_free_idx = '0;
    for (int entry = L2_MSHRS - 1; entry >= 0; entry--) begin
      if (!valid[entry]) begin
        o_free_idx = L2_MSHR_W'(entry);
      end
    end
  end

  assign o_free = i_live && !(&valid);

  // Window MSHRs and the generations they hold
  always_comb begin
    o_gen_held = '0;
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      window_entry[entry] = valid[entry] && line_r[entry].window;
      if (window_entry[entry]) begin
        o_gen_held |= N_GEN'(1) << line_r[entry].gen;
      end
    end
  end

  assign o_window_busy = |window_entry;

  // Entry fields for the read side and fill storage
  always_comb begin
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      o_line[entry]        = line_r[entry];
      o_sectors[entry]     = state_r[entry].sectors;
      o_err[entry]         = state_r[entry].err;
      o_pend_span[entry]   = state_r[entry].pend_span;
      o_beat_sector[entry] = state_r[entry].beat_sector;
    end
  end

  // Requests for an AR slot, one port each
  always_comb begin
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      logic issue;
      issue                = state_r[entry].pend && (state_r[entry].bursts != MAX_BURSTS);
      o_ar_req[entry]      = issue && !line_r[entry].window;
      o_host_ar_req[entry] = issue && line_r[entry].window;
    end
  end

  // Requests for fill read-out
  always_comb begin
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      o_fill_req[entry] = state_r[entry].valid && !state_r[entry].pend
                          && (state_r[entry].bursts == '0) && !state_r[entry].busy
                          && !state_r[entry].handed;
    end
  end

  // MSHR state
  assign mshr_alloc = i_alloc_valid && (i_alloc.sectors != '0);

  always_comb begin
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      logic                       merge_hit;
      logic                       dram_take;
      logic                       ar_take;
      sector_idx_t                take_first;
      sector_idx_t                take_last;
      logic                       r_close;
      logic        [BURSTS_W-1:0] still_open;
      logic        [N_SECTOR-1:0] new_sectors;

      alloc_hit[entry] = mshr_alloc && (o_free_idx == L2_MSHR_W'(entry));
      merge_hit        = i_merge_valid && (i_merge_idx == L2_MSHR_W'(entry));
      dram_take        = i_ar_load && i_ar_grant[entry];
      ar_take          = dram_take || (i_host_ar_load && i_host_ar_grant[entry]);
      take_first       = dram_take ? i_ar_first : i_host_ar_first;
      take_last        = dram_take ? i_ar_last : i_host_ar_last;
      new_sectors      = i_merge_sectors & ~state_r[entry].sectors;
      state_nxt[entry] = state_r[entry];

      // Burst leaves for the AR register
      if (ar_take) begin
        state_nxt[entry].pend = 1'b0;
      end

      // Widen a waiting burst, or queue another behind the issued one
      if (merge_hit && (new_sectors != '0)) begin
        state_nxt[entry].pend = 1'b1;
        if (state_r[entry].pend && !ar_take) begin
          state_nxt[entry].pend_span = span_of(state_r[entry].pend_span | new_sectors);
        end else begin
          state_nxt[entry].pend_span = span_of(new_sectors);
        end
        state_nxt[entry].sectors = state_r[entry].sectors | state_nxt[entry].pend_span;
      end

      // Open and close bursts
      if (i_beat_hit[entry] && i_beat_err) begin
        state_nxt[entry].err[state_r[entry].beat_sector] = 1'b1;
      end
      r_close    = i_beat_hit[entry] && i_beat_last;
      still_open = state_r[entry].bursts - BURSTS_W'(r_close);
      if (r_close) begin
        state_nxt[entry].beat_sector = state_r[entry].next_first;
        state_nxt[entry].head_last   = state_r[entry].next_last;
      end else if (i_beat_hit[entry]) begin
        state_nxt[entry].beat_sector = state_r[entry].beat_sector + 1'b1;
      end
      if (ar_take && (still_open == '0)) begin
        state_nxt[entry].beat_sector = take_first;
        state_nxt[entry].head_last   = take_last;
      end else if (ar_take) begin
        state_nxt[entry].next_first = take_first;
        state_nxt[entry].next_last  = take_last;
      end
      state_nxt[entry].bursts = still_open + BURSTS_W'(ar_take);

      // Fill hand-over
      if (i_fill_go && i_fill_grant[entry]) begin
        state_nxt[entry].busy     = 1'b1;
        state_nxt[entry].merge_ok = 1'b0;
      end
      if (i_fill_abort && (i_fill_abort_idx == L2_MSHR_W'(entry))) begin
        state_nxt[entry].busy = 1'b0;
      end
      if (i_fill_accept && (i_fill_accept_idx == L2_MSHR_W'(entry))) begin
        state_nxt[entry].handed = 1'b1;
      end
      if (i_fill_done_valid && (i_fill_done_idx == L2_MSHR_W'(entry))) begin
        state_nxt[entry].valid = 1'b0;
      end

      // New allocation
      if (alloc_hit[entry]) begin
        state_nxt[entry]           = '0;
        state_nxt[entry].valid     = 1'b1;
        state_nxt[entry].sectors   = span_of(i_alloc.sectors);
        state_nxt[entry].pend      = 1'b1;
        state_nxt[entry].pend_span = span_of(i_alloc.sectors);
        state_nxt[entry].merge_ok  = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
        state_r[entry] <= '0;
      end
    end else begin
      for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
        state_r[entry] <= state_nxt[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      if (alloc_hit[entry]) begin
        line_r[entry].laddr  <= i_alloc.laddr;
        line_r[entry].way    <= i_alloc.way;
        line_r[entry].window <= i_alloc.window;
        line_r[entry].gen    <= i_alloc.gen;
      end
    end
  end

`ifndef SYNTHESIS
  logic [L2_MSHRS-1:0] alloc_dup;
  logic [L2_MSHRS-1:0] busy_entries;
  logic [L2_MSHRS-1:0] beat_closed;
  logic [L2_MSHRS-1:0] beat_last_wrong;
  logic [L2_MSHRS-1:0] bursts_over;

  always_comb begin
    for (int unsigned entry = 0; entry < L2_MSHRS; entry++) begin
      logic done;
      logic at_last;
      done = i_fill_done_valid && (i_fill_done_idx == L2_MSHR_W'(entry));
      at_last = state_r[entry].beat_sector == state_r[entry].head_last;
      alloc_dup[entry] = valid[entry] && (line_r[entry].laddr == i_alloc.laddr) && !done;
      busy_entries[entry] = state_r[entry].busy && !state_r[entry].handed;
      beat_closed[entry] = i_beat_hit[entry] && (state_r[entry].bursts == '0);
      beat_last_wrong[entry] = i_beat_hit[entry] && (i_beat_last != at_last);
      bursts_over[entry] = state_r[entry].bursts > MAX_BURSTS;
    end
  end

  a_beat_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_closed == '0)
  else $error("rl_l2_mshr_table: R beat for an MSHR with no open burst");

  a_rlast_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_last_wrong == '0)
  else $error("rl_l2_mshr_table: RLAST does not match the burst length");

  a_bursts_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bursts_over == '0)
  else $error("rl_l2_mshr_table: more than two bursts open on one MSHR");

  a_beat_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_beat_hit))
  else $error("rl_l2_mshr_table: one R beat for two MSHRs");

  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_ar_load && i_host_ar_load && ((i_ar_grant & i_host_ar_grant) != '0)))
  else $error("rl_l2_mshr_table: one MSHR issued on both ports");

  a_alloc_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mshr_alloc |-> (alloc_dup == '0))
  else $error("rl_l2_mshr_table: line allocated twice");

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mshr_alloc |-> o_free)
  else $error("rl_l2_mshr_table: allocation without a free entry");

  a_alloc_something :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> (i_alloc.sectors != '0) || i_alloc.wb)
  else $error("rl_l2_mshr_table: allocation with no sector to fetch and no victim");

  a_merge_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_merge_valid |-> state_r[i_merge_idx].valid && state_r[i_merge_idx].merge_ok)
  else $error("rl_l2_mshr_table: merge into an MSHR that cannot take it");

  a_merge_alloc_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_merge_valid && mshr_alloc && (i_merge_idx == o_free_idx)))
  else $error("rl_l2_mshr_table: merge and allocation of one entry");

  a_fill_done_handed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_done_valid |-> state_r[i_fill_done_idx].valid && state_r[i_fill_done_idx].handed)
  else $error("rl_l2_mshr_table: fill done for an MSHR whose fill was not handed over");

  a_fill_path_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(busy_entries) <= 3)
  else $error("rl_l2_mshr_table: more fills in flight than the read-out path holds");

  a_lookup_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lookup_match))
  else $error("rl_l2_mshr_table: two MSHRs hold one line");

  a_gen_held_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_window_busy == (o_gen_held != '0))
  else $error("rl_l2_mshr_table: held generations disagree with the window MSHRs");
`endif

endmodule
