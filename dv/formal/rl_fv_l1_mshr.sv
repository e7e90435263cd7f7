// Formal harness of rl_l1_mshr with rl_l1_fill: no fill installs a sector
// that was invalidated after its MSHR was allocated, and every merged load is
// answered exactly once. The harness plays the tile pipeline's P1 and the
// crossbar, and one load picked by the solver carries a tag no other load has.
module rl_fv_l1_mshr
  import rl_pkg::*;
#(
    localparam logic [TAG_W-1:0] WATCH_TAG = '0,
    localparam int unsigned CNT_W = $clog2(L1_MERGE + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Request in P1 and what it does when it fires
    input logic [ LADDR_W-1:0] i_laddr,
    input logic [N_SECTOR-1:0] i_sectors,
    input logic [N_SECTOR-1:0] i_missing,
    input logic                i_alloc,
    input logic                i_merge,
    input logic                i_inval,
    input logic [  WARP_W-1:0] i_warp,
    input logic [   TAG_W-1:0] i_tag,
    input logic [L1_WAY_W-1:0] i_alloc_way,
    input logic                i_flash,

    // Replays: taken into P1, then leaving P1
    input logic i_rep_take,
    input logic i_rep_fire,

    // Crossbar responses and the CU port
    input logic  i_xrsp_valid,
    input xrsp_t i_xrsp,
    input logic  i_rsp_take,

    // Picks the watched load among the allocations and merges
    input logic i_watch
);

  localparam int unsigned N = L1_MSHRS;

  // Units under test
  logic                                   look_busy;
  logic [ L1_WAY_W-1:0]                   look_way;
  logic                                   look_merge;
  logic                                   look_full;
  logic [  L1_WAYS-1:0]                   look_reserved;
  logic [L1_MSHR_W-1:0]                   look_idx;
  logic                                   free;
  logic [L1_MSHR_W-1:0]                   free_idx;
  logic                                   retire;
  logic [L1_MSHR_W-1:0]                   retire_idx;
  logic [        N-1:0]                   active;
  logic [        N-1:0]                   blocked;
  logic [        N-1:0][ L1_SET_W-1:0]    set;
  logic [        N-1:0][ L1_WAY_W-1:0]    way;
  logic [        N-1:0][ N_SECTOR-1:0]    pending;
  logic [        N-1:0][ N_SECTOR-1:0]    stale;
  logic                                   rep_valid;
  logic [L1_MSHR_W-1:0]                   rep_idx;
  logic [   WARP_W-1:0]                   rep_warp;
  logic [    TAG_W-1:0]                   rep_tag;
  logic [ N_SECTOR-1:0]                   rep_sectors;
  logic [ N_SECTOR-1:0]                   rep_err;
  logic [  LADDR_W-1:0]                   rep_laddr;
  logic [ L1_WAY_W-1:0]                   rep_way;
  logic                                   rep_last;
  logic                                   xrsp_ready;
  logic                                   rsp_valid;
  cu_rsp_t                                rsp;
  logic                                   rsp_ack;
  logic                                   rsp_epoch;
  logic                                   wr_valid;
  logic [L1_MSHR_W-1:0]                   wr_mshr;
  logic [ L1_SET_W-1:0]                   wr_set;
  logic [ L1_WAY_W-1:0]                   wr_way;
  logic [ N_SECTOR-1:0]                   wr_sectors;
  logic [ N_SECTOR-1:0]                   wr_err;
  logic [ N_SECTOR-1:0]                   wr_written;
  logic [ N_SECTOR-1:0]                   wr_install;
  logic [ N_SECTOR-1:0][SECTOR_W-1:0]     wr_data;

  rl_l1_mshr u_mshr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_look_laddr   (i_laddr),
      .i_look_missing (i_missing),
      .o_look_busy    (look_busy),
      .o_look_way     (look_way),
      .o_look_merge   (look_merge),
      .o_look_full    (look_full),
      .o_look_reserved(look_reserved),
      .o_look_idx     (look_idx),
      .o_free         (free),
      .o_free_idx     (free_idx),
      .i_alloc        (i_alloc),
      .i_merge        (i_merge),
      .i_inval        (i_inval),
      .i_warp         (i_warp),
      .i_tag          (i_tag),
      .i_sectors      (i_sectors),
      .i_alloc_way    (i_alloc_way),
      .i_retire       (retire),
      .i_retire_idx   (retire_idx),
      .i_flash        (i_flash),
      .i_fill         (wr_valid),
      .i_fill_idx     (wr_mshr),
      .i_fill_sectors (wr_sectors),
      .i_fill_err     (wr_err),
      .o_active       (active),
      .o_blocked      (blocked),
      .o_set          (set),
      .o_way          (way),
      .o_pending      (pending),
      .o_stale        (stale),
      .o_rep_valid    (rep_valid),
      .o_rep_idx      (rep_idx),
      .o_rep_warp     (rep_warp),
      .o_rep_tag      (rep_tag),
      .o_rep_sectors  (rep_sectors),
      .o_rep_err      (rep_err),
      .o_rep_laddr    (rep_laddr),
      .o_rep_way      (rep_way),
      .o_rep_last     (rep_last),
      .i_rep_take     (i_rep_take)
  );

  rl_l1_fill u_fill (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_xrsp_valid  (i_xrsp_valid),
      .o_xrsp_ready  (xrsp_ready),
      .i_xrsp        (i_xrsp),
      .i_mshr_active (active),
      .i_mshr_blocked(blocked),
      .i_mshr_set    (set),
      .i_mshr_way    (way),
      .i_mshr_pending(pending),
      .i_mshr_stale  (stale),
      .o_rsp_valid   (rsp_valid),
      .o_rsp         (rsp),
      .o_rsp_ack     (rsp_ack),
      .o_rsp_epoch   (rsp_epoch),
      .i_rsp_take    (i_rsp_take),
      .o_wr_valid    (wr_valid),
      .o_wr_mshr     (wr_mshr),
      .o_wr_set      (wr_set),
      .o_wr_way      (wr_way),
      .o_wr_sectors  (wr_sectors),
      .o_wr_err      (wr_err),
      .o_wr_written  (wr_written),
      .o_wr_install  (wr_install),
      .o_wr_data     (wr_data)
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

  // P1 holds one replay at a time, and a replay retires its MSHR as its last
  // load leaves P1
  logic                 p1_rep_r;
  logic [L1_MSHR_W-1:0] p1_rep_idx_r;
  logic                 p1_rep_last_r;

  assign retire     = p1_rep_r && i_rep_fire && p1_rep_last_r;
  assign retire_idx = p1_rep_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_rep_r <= 1'b0;
    end else if (i_rep_take) begin
      p1_rep_r <= 1'b1;
    end else if (i_rep_fire) begin
      p1_rep_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rep_take) begin
      p1_rep_idx_r  <= rep_idx;
      p1_rep_last_r <= rep_last;
    end
  end

  // Fetches still owed by the crossbar, per MSHR and half
  logic [N-1:0][N_HALF-1:0] owed_r;
  logic        [N_HALF-1:0] beat_half;
  logic                     xrsp_take;
  logic                     xrsp_stall_r;
  xrsp_t                    xrsp_r;

  assign beat_half = N_HALF'(1) << i_xrsp.half;
  assign xrsp_take = i_xrsp_valid && xrsp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r       <= '0;
      xrsp_stall_r <= 1'b0;
    end else begin
      xrsp_stall_r <= i_xrsp_valid && !xrsp_ready;
      if (xrsp_take && i_xrsp.id.fill) begin
        owed_r[i_xrsp.id.mshr] <= i_xrsp.last ? '0 : owed_r[i_xrsp.id.mshr] & ~beat_half;
      end
      if (i_alloc) begin
        owed_r[free_idx] <= {|i_missing[3:2], |i_missing[1:0]};
      end
    end
    xrsp_r <= i_xrsp;
  end

  // Environment. P1 fires a request only while it holds no replay, and a
  // replay enters P1 only as P1 empties. A load allocates only when the tile
  // would let it: a free MSHR, no merge, no full usable entry, the chain's
  // way or an unreserved one, and no second blocked MSHR. The crossbar
  // answers a fetch with one beat per half in any order, the last marked, or
  // with an early last beat that carries an error.
  always_comb begin
    if (check) begin
      assume (32'(i_alloc) + 32'(i_merge) + 32'(i_inval) <= 1);
      assume (!(i_alloc || i_merge || i_inval) || !p1_rep_r);
      assume (!i_rep_take || (rep_valid && (!p1_rep_r || i_rep_fire)));
      assume (!i_rep_fire || p1_rep_r);
      assume ((i_missing & ~i_sectors) == '0);
      assume (!(i_alloc || i_merge) || (i_missing != '0));
      assume (!i_merge || look_merge);
      assume (!i_alloc || (free && !look_merge && !look_full));
      assume (!i_alloc || !(look_busy && (|blocked)));
      assume (!i_alloc || (look_busy ? (i_alloc_way == look_way) : !look_reserved[i_alloc_way]));
      assume (!i_rsp_take || rsp_valid);
      if (xrsp_stall_r) begin
        assume (i_xrsp_valid && (i_xrsp.id == xrsp_r.id) && (i_xrsp.op == xrsp_r.op)
                && (i_xrsp.half == xrsp_r.half) && (i_xrsp.err == xrsp_r.err)
                && (i_xrsp.last == xrsp_r.last));
      end
      if (i_xrsp_valid && i_xrsp.id.fill) begin
        assume (32'(i_xrsp.id.mshr) < N);
        assume ((owed_r[i_xrsp.id.mshr] & beat_half) != '0);
        assume (i_xrsp.last == ((owed_r[i_xrsp.id.mshr] == beat_half) || i_xrsp.last && i_xrsp.err));
      end
    end else begin
      assume (!i_xrsp_valid);
    end
  end

  // Shadow of every MSHR: its line, way and the sectors invalidated since it
  // was allocated, by a flash or by an invalidating access to its line
  logic [N-1:0]                open_r;
  logic [N-1:0][  LADDR_W-1:0] line_r;
  logic [N-1:0][ L1_WAY_W-1:0] line_way_r;
  logic [N-1:0][ N_SECTOR-1:0] inval_r;
  logic [N-1:0][    CNT_W-1:0] placed_r;
  logic [N-1:0][    CNT_W-1:0] answered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r     <= '0;
      inval_r    <= '0;
      placed_r   <= '0;
      answered_r <= '0;
    end else begin
      for (int unsigned k = 0; k < N; k++) begin
        if (i_flash) begin
          inval_r[k] <= '1;
        end else if (i_inval && open_r[k] && (line_r[k] == i_laddr)) begin
          inval_r[k] <= inval_r[k] | i_sectors;
        end
        if (i_merge && (look_idx == L1_MSHR_W'(k))) begin
          placed_r[k] <= placed_r[k] + 1'b1;
        end
        if (i_rep_take && (rep_idx == L1_MSHR_W'(k))) begin
          answered_r[k] <= answered_r[k] + 1'b1;
        end
        if (retire && (retire_idx == L1_MSHR_W'(k))) begin
          open_r[k] <= 1'b0;
        end
        if (i_alloc && (free_idx == L1_MSHR_W'(k))) begin
          open_r[k]     <= 1'b1;
          line_r[k]     <= i_laddr;
          line_way_r[k] <= i_alloc_way;
          inval_r[k]    <= i_flash ? '1 : '0;
          placed_r[k]   <= CNT_W'(1);
          answered_r[k] <= '0;
        end
      end
    end
  end

  // The watched load: its MSHR, line, warp and sectors
  logic                 watch_now;
  logic                 watch_r;
  logic                 watch_done_r;
  logic                 watch_answered_r;
  logic [L1_MSHR_W-1:0] watch_idx_r;
  logic [  LADDR_W-1:0] watch_laddr_r;
  logic [   WARP_W-1:0] watch_warp_r;
  logic [ N_SECTOR-1:0] watch_sectors_r;
  logic [    CNT_W-1:0] watch_slot_r;
  logic                 watch_rep;

  assign watch_now = (i_alloc || i_merge) && i_watch && !watch_r;
  assign watch_rep = i_rep_take && (rep_tag == WATCH_TAG);

  always_comb begin
    if (check && (i_alloc || i_merge)) begin
      assume ((i_tag == WATCH_TAG) == watch_now);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r          <= 1'b0;
      watch_done_r     <= 1'b0;
      watch_answered_r <= 1'b0;
    end else begin
      if (watch_now) begin
        watch_r <= 1'b1;
      end
      if (watch_rep) begin
        watch_answered_r <= 1'b1;
      end
      if (watch_r && retire && (retire_idx == watch_idx_r)) begin
        watch_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_now) begin
      watch_idx_r     <= i_alloc ? free_idx : look_idx;
      watch_laddr_r   <= i_laddr;
      watch_warp_r    <= i_warp;
      watch_sectors_r <= i_sectors;
      watch_slot_r    <= i_alloc ? '0 : placed_r[look_idx];
    end
  end

  // A sector becomes valid in the tile when a fill installs it, unless a
  // flash or an invalidating access to the line clears it in the same cycle
  logic [N_SECTOR-1:0] sets_valid;
  logic                fill_seen;

  assign sets_valid = (wr_valid && !i_flash) ? wr_install
      & ~((i_inval && (line_r[wr_mshr] == i_laddr)) ? i_sectors : '0) : '0;
  assign fill_seen = (owed_r[rep_idx] == '0)
      && !(u_fill.x1_valid_r && u_fill.x1_r.id.fill && (u_fill.x1_r.id.mshr == rep_idx))
      && !(u_fill.hold_valid_r && (u_fill.hold_idx_r == rep_idx));

  // Properties
  always_comb begin
    if (check) begin
      p_no_stale_install : assert ((sets_valid & inval_r[wr_mshr]) == '0);
      p_fill_open : assert (!wr_valid || open_r[wr_mshr]);
      p_fill_place :
      assert (!wr_valid || ((wr_set == l1_set_of(line_r[wr_mshr])) && (wr_way == line_way_r[wr_mshr])));
      p_answer_open : assert (!i_rep_take || (open_r[rep_idx] && (answered_r[rep_idx] < placed_r[rep_idx])));
      p_answer_after_fill : assert (!i_rep_take || fill_seen);
      p_answer_line : assert (!i_rep_take || ((rep_laddr == line_r[rep_idx]) && (rep_way == line_way_r[rep_idx])));
      p_retire_all : assert (!retire || (answered_r[retire_idx] == placed_r[retire_idx]));
      p_placed : assert (!i_merge || (placed_r[look_idx] < CNT_W'(L1_MERGE)));
      p_watch_once :
      assert (!watch_rep || (watch_r && !watch_answered_r && (rep_idx == watch_idx_r)));
      p_watch_fields :
      assert (!watch_rep || ((rep_laddr == watch_laddr_r) && (rep_warp == watch_warp_r)
                             && (rep_sectors == watch_sectors_r)));
      p_watch_retire :
      assert (!(watch_r && !watch_done_r && retire && (retire_idx == watch_idx_r)) || watch_answered_r);
    end
  end

  // Invariants on the MSHR file's own state that make the properties
  // inductive: the shadow counts follow the entries, and a started entry has
  // answered the loads ahead of its replay slot
  always_comb begin
    if (check) begin
      for (int unsigned k = 0; k < N; k++) begin
        assert (open_r[k] == u_mshr.active_r[k]);
        if (open_r[k]) begin
          assert (placed_r[k] == u_mshr.count_r[k]);
          assert (line_r[k] == u_mshr.laddr_r[k]);
          assert (line_way_r[k] == u_mshr.way_r[k]);
          if (!u_mshr.started_r[k]) begin
            assert (answered_r[k] == '0);
          end else if (u_mshr.rep_valid_r && (u_mshr.rep_idx_r == L1_MSHR_W'(k))) begin
            assert (answered_r[k] == CNT_W'(u_mshr.rep_slot_r));
          end else begin
            assert (answered_r[k] == placed_r[k]);
          end
        end
      end
      h_p1_last : assert (!(p1_rep_r && p1_rep_last_r) || (answered_r[p1_rep_idx_r] == placed_r[p1_rep_idx_r]));
      h_p1_open : assert (!p1_rep_r || open_r[p1_rep_idx_r]);
      if (watch_r && !watch_done_r) begin
        assert (open_r[watch_idx_r] && (watch_slot_r < placed_r[watch_idx_r]));
        assert (watch_answered_r == (answered_r[watch_idx_r] > watch_slot_r));
      end
    end
  end

  // Reachability
  always_comb begin
    if (check) begin
      c_stale_fill : cover (wr_valid && (wr_sectors & inval_r[wr_mshr]) != '0);
      c_parked_fill : cover (wr_valid && !u_fill.x1_valid_r && u_fill.hold_valid_r);
      c_merged_answer : cover (watch_rep && (placed_r[rep_idx] == CNT_W'(L1_MERGE)) && !rep_last);
      c_all_merged : cover ((&active) && (placed_r == {N{CNT_W'(L1_MERGE)}}));
      c_chain_retire : cover (retire && (|blocked));
      c_error_early : cover (xrsp_take && i_xrsp.id.fill && i_xrsp.err && i_xrsp.last
                             && (owed_r[i_xrsp.id.mshr] != beat_half));
    end
  end

endmodule
