// Formal harness of rl_l2_mshr: every allocated MSHR produces one fill and is
// freed once, read IDs in flight belong to one live allocation, and every
// reserved write-back entry is released once, after its write response. The
// harness plays the bank pipeline, a DRAM port and the host port, and keeps
// its own shadow of every MSHR, burst and write-back entry.
module rl_fv_l2_mshr
  import rl_pkg::*;
#(
    localparam int unsigned BANK = 1,
    localparam int unsigned BEAT_CNT_W = 3,
    localparam int unsigned QUEUE = 2,
    // One set bit and two tag bits of the line address
    localparam logic [LADDR_W-1:0] LINE_BITS = LADDR_W'(1) << BANK_W
        | LADDR_W'(3) << (BANK_W + L2_SET_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Bank pipeline
    input logic        [  LADDR_W-1:0] i_lookup_laddr,
    input logic                        i_alloc_valid,
    input l2_alloc_t                   i_alloc,
    input logic                        i_merge_valid,
    input logic        [L2_MSHR_W-1:0] i_merge_idx,
    input logic        [ N_SECTOR-1:0] i_merge_sectors,
    input logic                        i_wb_data_valid,
    input l2_wb_data_t                 i_wb_data,
    input logic                        i_fill_ready,
    input logic                        i_fill_done_valid,
    input logic        [L2_MSHR_W-1:0] i_fill_done_idx,

    // DRAM and host ports
    input logic   i_ar_ready,
    input logic   i_r_valid,
    input axi_r_t i_r,
    input logic   i_host_ar_ready,
    input logic   i_host_r_valid,
    input axi_r_t i_host_r,
    input logic   i_aw_ready,
    input logic   i_w_ready,
    input logic   i_b_valid,
    input axi_b_t i_b
);

  localparam int unsigned N = L2_MSHRS;

  logic                        lookup_mshr_hit;
  logic     [L2_MSHR_W-1:0]    lookup_mshr_idx;
  logic     [ N_SECTOR-1:0]    lookup_mshr_sectors;
  logic                        lookup_mshr_merge_ok;
  logic                        lookup_wb_hit;
  logic     [  L2_WB_W-1:0]    lookup_wb_idx;
  logic     [  L2_WAYS-1:0]    lookup_held_ways;
  logic                        mshr_free;
  logic     [L2_MSHR_W-1:0]    mshr_free_idx;
  logic                        wb_free;
  logic     [  L2_WB_W-1:0]    wb_free_idx;
  logic                        fill_valid;
  l2_fill_t                    fill;
  logic                        wb_release_valid;
  logic     [  L2_WB_W-1:0]    wb_release_idx;
  logic                        ar_valid;
  axi_ax_t                     ar;
  logic                        r_ready;
  logic                        host_ar_valid;
  axi_ax_t                     host_ar;
  logic                        host_r_ready;
  logic     [    N_GEN-1:0]    gen_held;
  logic                        window_busy;
  logic                        aw_valid;
  axi_ax_t                     aw;
  logic                        w_valid;
  axi_w_t                      w;
  logic                        b_ready;
  logic                        err_valid;
  err_evt_t                    err;

  rl_l2_mshr #(
      .BANK(BANK)
  ) u_mshr (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_lookup_laddr        (i_lookup_laddr),
      .o_lookup_mshr_hit     (lookup_mshr_hit),
      .o_lookup_mshr_idx     (lookup_mshr_idx),
      .o_lookup_mshr_sectors (lookup_mshr_sectors),
      .o_lookup_mshr_merge_ok(lookup_mshr_merge_ok),
      .o_lookup_wb_hit       (lookup_wb_hit),
      .o_lookup_wb_idx       (lookup_wb_idx),
      .o_lookup_held_ways    (lookup_held_ways),
      .o_mshr_free           (mshr_free),
      .o_mshr_free_idx       (mshr_free_idx),
      .o_wb_free             (wb_free),
      .o_wb_free_idx         (wb_free_idx),
      .i_alloc_valid         (i_alloc_valid),
      .i_alloc               (i_alloc),
      .i_merge_valid         (i_merge_valid),
      .i_merge_idx           (i_merge_idx),
      .i_merge_sectors       (i_merge_sectors),
      .i_wb_data_valid       (i_wb_data_valid),
      .i_wb_data             (i_wb_data),
      .o_fill_valid          (fill_valid),
      .o_fill                (fill),
      .i_fill_ready          (i_fill_ready),
      .i_fill_done_valid     (i_fill_done_valid),
      .i_fill_done_idx       (i_fill_done_idx),
      .o_wb_release_valid    (wb_release_valid),
      .o_wb_release_idx      (wb_release_idx),
      .o_ar_valid            (ar_valid),
      .o_ar                  (ar),
      .i_ar_ready            (i_ar_ready),
      .i_r_valid             (i_r_valid),
      .i_r                   (i_r),
      .o_r_ready             (r_ready),
      .o_host_ar_valid       (host_ar_valid),
      .o_host_ar             (host_ar),
      .i_host_ar_ready       (i_host_ar_ready),
      .i_host_r_valid        (i_host_r_valid),
      .i_host_r              (i_host_r),
      .o_host_r_ready        (host_r_ready),
      .o_gen_held            (gen_held),
      .o_window_busy         (window_busy),
      .o_aw_valid            (aw_valid),
      .o_aw                  (aw),
      .i_aw_ready            (i_aw_ready),
      .o_w_valid             (w_valid),
      .o_w                   (w),
      .i_w_ready             (i_w_ready),
      .i_b_valid             (i_b_valid),
      .i_b                   (i_b),
      .o_b_ready             (b_ready),
      .o_err_valid           (err_valid),
      .o_err                 (err)
  );

  // Reset in the first cycle
  logic started = 1'b0;
  logic live_r;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
    live_r  <= i_rst_n;
  end

  always_comb begin
    if (!started) begin
      assume (!i_rst_n);
    end
  end

  logic check;
  assign check = started && i_rst_n;

  // Handshakes
  logic                 mshr_alloc;
  logic                 wb_reserve;
  logic                 fill_fire;
  logic                 ar_fire;
  logic                 host_ar_fire;
  logic                 r_fire;
  logic                 host_r_fire;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 b_fire;
  logic [L2_MSHR_W-1:0] ar_mshr;
  logic [L2_MSHR_W-1:0] host_ar_mshr;
  logic [L2_MSHR_W-1:0] r_mshr;
  logic [L2_MSHR_W-1:0] host_r_mshr;
  logic [  L2_WB_W-1:0] aw_entry;
  logic [  L2_WB_W-1:0] b_entry;

  assign mshr_alloc   = i_alloc_valid && (i_alloc.sectors != '0);
  assign wb_reserve   = i_alloc_valid && i_alloc.wb;
  assign fill_fire    = fill_valid && i_fill_ready;
  assign ar_fire      = ar_valid && i_ar_ready;
  assign host_ar_fire = host_ar_valid && i_host_ar_ready;
  assign r_fire       = i_r_valid && r_ready;
  assign host_r_fire  = i_host_r_valid && host_r_ready;
  assign aw_fire      = aw_valid && i_aw_ready;
  assign w_fire       = w_valid && i_w_ready;
  assign b_fire       = i_b_valid && b_ready;
  assign ar_mshr      = ar.id[L2_MSHR_W-1:0];
  assign host_ar_mshr = host_ar.id[L2_MSHR_W-1:0];
  assign r_mshr       = i_r.id[L2_MSHR_W-1:0];
  assign host_r_mshr  = i_host_r.id[L2_MSHR_W-1:0];
  assign aw_entry     = aw.id[L2_WB_W-1:0];
  assign b_entry      = i_b.id[L2_WB_W-1:0];

  // Shadow of every MSHR: alive from allocation to its done, the line and
  // sectors asked for, and whether its fill has been taken
  logic [N-1:0]                alive_r;
  logic [N-1:0]                filled_r;
  logic [N-1:0][  LADDR_W-1:0] laddr_r;
  logic [N-1:0][ L2_WAY_W-1:0] way_r;
  logic [N-1:0]                window_r;
  logic [N-1:0][ L2_GEN_W-1:0] gen_r;
  logic [N-1:0][ N_SECTOR-1:0] asked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_r  <= '0;
      filled_r <= '0;
    end else begin
      for (int unsigned k = 0; k < N; k++) begin
        if (i_merge_valid && (i_merge_idx == L2_MSHR_W'(k))) begin
          asked_r[k] <= asked_r[k] | i_merge_sectors;
        end
        if (fill_fire && (fill.mshr == L2_MSHR_W'(k))) begin
          filled_r[k] <= 1'b1;
        end
        if (i_fill_done_valid && (i_fill_done_idx == L2_MSHR_W'(k))) begin
          alive_r[k] <= 1'b0;
        end
        if (mshr_alloc && (mshr_free_idx == L2_MSHR_W'(k))) begin
          alive_r[k]  <= 1'b1;
          filled_r[k] <= 1'b0;
          laddr_r[k]  <= i_alloc.laddr;
          way_r[k]    <= i_alloc.way;
          window_r[k] <= i_alloc.window;
          gen_r[k]    <= i_alloc.gen;
          asked_r[k]  <= i_alloc.sectors;
        end
      end
    end
  end

  // Read bursts in flight per ID, oldest first, as beats still to come. A
  // port answers the bursts of one ID in order and may interleave IDs.
  typedef logic [QUEUE-1:0][BEAT_CNT_W-1:0] burst_queue_t;

  burst_queue_t [N-1:0]          dram_q_r;
  burst_queue_t [N-1:0]          host_q_r;
  logic         [N-1:0][  1:0]   dram_n_r;
  logic         [N-1:0][  1:0]   host_n_r;
  logic         [N-1:0][HOST_ID_W-1:0] dram_id_r;
  logic         [N-1:0][HOST_ID_W-1:0] host_id_r;

  function automatic logic [BEAT_CNT_W-1:0] beats_of_burst(input axi_ax_t ax);
    return BEAT_CNT_W'(ax.len) + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dram_n_r <= '0;
      host_n_r <= '0;
    end else begin
      for (int unsigned k = 0; k < N; k++) begin
        logic [1:0] dram_n;
        logic [1:0] host_n;
        dram_n = dram_n_r[k];
        host_n = host_n_r[k];
        if (r_fire && (r_mshr == L2_MSHR_W'(k))) begin
          if (i_r.last) begin
            dram_q_r[k][0] <= dram_q_r[k][1];
            dram_n = dram_n - 1'b1;
          end else begin
            dram_q_r[k][0] <= dram_q_r[k][0] - 1'b1;
          end
        end
        if (host_r_fire && (host_r_mshr == L2_MSHR_W'(k))) begin
          if (i_host_r.last) begin
            host_q_r[k][0] <= host_q_r[k][1];
            host_n = host_n - 1'b1;
          end else begin
            host_q_r[k][0] <= host_q_r[k][0] - 1'b1;
          end
        end
        if (ar_fire && (ar_mshr == L2_MSHR_W'(k))) begin
          dram_q_r[k][dram_n[0]] <= beats_of_burst(ar);
          dram_id_r[k] <= ar.id;
          dram_n = dram_n + 1'b1;
        end
        if (host_ar_fire && (host_ar_mshr == L2_MSHR_W'(k))) begin
          host_q_r[k][host_n[0]] <= beats_of_burst(host_ar);
          host_id_r[k] <= host_ar.id;
          host_n = host_n + 1'b1;
        end
        dram_n_r[k] <= dram_n;
        host_n_r[k] <= host_n;
      end
    end
  end

  // Write-back entries: reserved, holding the victim, address sent, last W
  // beat sent. The write response frees an entry at once, and its release
  // to the pipeline is due in the next cycle.
  typedef enum logic [2:0] {
    WB_FREE,
    WB_RESERVED,
    WB_DATA,
    WB_SENT,
    WB_WRITTEN
  } wb_shadow_e;

  wb_shadow_e                 wb_r      [L2_WB];
  logic       [  L2_WB-1:0]   release_due_r;
  logic       [LADDR_W-1:0]   wb_laddr_r[L2_WB];
  logic       [  L2_WB_W-1:0] w_order_r [L2_WB];
  logic       [  L2_WB_W:0]   w_count_r;
  logic       [  L2_WB_W-1:0] w_head;

  assign w_head = w_order_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned e = 0; e < L2_WB; e++) begin
        wb_r[e] <= WB_FREE;
      end
      w_count_r     <= '0;
      release_due_r <= '0;
    end else begin
      for (int unsigned e = 0; e < L2_WB; e++) begin
        release_due_r[e] <= b_fire && (b_entry == L2_WB_W'(e));
        if (b_fire && (b_entry == L2_WB_W'(e))) begin
          wb_r[e] <= WB_FREE;
        end
        if (w_fire && w.last && (w_count_r != '0) && (w_head == L2_WB_W'(e))) begin
          wb_r[e] <= WB_WRITTEN;
        end
        if (aw_fire && (aw_entry == L2_WB_W'(e))) begin
          wb_r[e] <= WB_SENT;
        end
        if (i_wb_data_valid && (i_wb_data.idx == L2_WB_W'(e))) begin
          wb_r[e]       <= WB_DATA;
          wb_laddr_r[e] <= i_wb_data.laddr;
        end
        if (wb_reserve && (wb_free_idx == L2_WB_W'(e))) begin
          wb_r[e] <= WB_RESERVED;
        end
      end

      // Order of the W bursts
      begin
        logic [L2_WB_W:0] count;
        count = w_count_r;
        if (w_fire && w.last && (count != '0)) begin
          for (int unsigned slot = 0; slot + 1 < L2_WB; slot++) begin
            w_order_r[slot] <= w_order_r[slot+1];
          end
          count = count - 1'b1;
        end
        if (aw_fire && (count < (L2_WB_W + 1)'(L2_WB))) begin
          w_order_r[count[L2_WB_W-1:0]] <= aw_entry;
          count = count + 1'b1;
        end
        w_count_r <= count;
      end
    end
  end

  // Environment. The pipeline allocates only with a free entry and never
  // for a line an MSHR still holds, merges only into an entry that accepts
  // merges, sends a victim only to a reserved entry and reports a fill done
  // only after the fill was taken. The ports answer only bursts in flight,
  // with RLAST on the last beat, hold a host beat until it is taken, and
  // send a B only for a burst whose last W beat has gone.
  // Lines are drawn from eight, two sets of four tags, because the unit only
  // compares line addresses and their set bits
  always_comb begin
    assume ((i_alloc.laddr & ~LINE_BITS) == '0);
    assume ((i_lookup_laddr & ~LINE_BITS) == '0);
    assume ((i_wb_data.laddr & ~LINE_BITS) == '0);
  end

  always_comb begin
    if (check) begin
      assume (!i_alloc_valid || (i_alloc.sectors != '0) || i_alloc.wb);
      assume (!mshr_alloc || mshr_free);
      assume (!wb_reserve || wb_free);
      for (int unsigned k = 0; k < N; k++) begin
        assume (!(mshr_alloc && alive_r[k] && (laddr_r[k] == i_alloc.laddr)
                  && !(i_fill_done_valid && (i_fill_done_idx == L2_MSHR_W'(k)))));
      end
      assume (!i_merge_valid || (alive_r[i_merge_idx] && (laddr_r[i_merge_idx] == i_lookup_laddr)
                                 && lookup_mshr_merge_ok));
      assume (!i_wb_data_valid || (wb_r[i_wb_data.idx] == WB_RESERVED));
      assume (!i_fill_done_valid || (alive_r[i_fill_done_idx] && filled_r[i_fill_done_idx]));
      if (i_r_valid) begin
        assume (dram_n_r[r_mshr] != '0);
        assume (i_r.id == dram_id_r[r_mshr]);
        assume (i_r.last == (dram_q_r[r_mshr][0] == BEAT_CNT_W'(1)));
      end
      if (i_host_r_valid) begin
        assume (host_n_r[host_r_mshr] != '0);
        assume (i_host_r.id == host_id_r[host_r_mshr]);
        assume (i_host_r.last == (host_q_r[host_r_mshr][0] == BEAT_CNT_W'(1)));
      end
      if (i_b_valid) begin
        assume (wb_r[b_entry] == WB_WRITTEN);
        assume (i_b.id == HOST_ID_W'({BANK[0], (DRAM_ID_W - 1)'(b_entry)}));
      end
    end else begin
      assume (!i_r_valid && !i_host_r_valid && !i_b_valid);
    end
  end

  // A host beat waits for RREADY with its contents held
  logic   host_r_stall_r;
  axi_r_t host_r_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_r_stall_r <= 1'b0;
    end else begin
      host_r_stall_r <= i_host_r_valid && !host_r_ready;
    end
    host_r_held_r <= i_host_r;
  end

  always_comb begin
    if (check && host_r_stall_r) begin
      assume (i_host_r_valid && (i_host_r.id == host_r_held_r.id)
              && (i_host_r.last == host_r_held_r.last) && (i_host_r.resp == host_r_held_r.resp));
    end
  end

  // Properties
  logic [N-1:0] lookup_alive;
  logic         room;
  logic         wb_room;

  always_comb begin
    room = 1'b0;
    for (int unsigned k = 0; k < N; k++) begin
      lookup_alive[k] = alive_r[k] && (laddr_r[k] == i_lookup_laddr);
      room |= !alive_r[k];
    end
    wb_room = 1'b0;
    for (int unsigned e = 0; e < L2_WB; e++) begin
      wb_room |= (wb_r[e] == WB_FREE);
    end
  end

  always_comb begin
    if (check) begin
      // Allocation and freeing
      p_alloc_dead : assert (!mshr_alloc || !alive_r[mshr_free_idx]);
`ifdef RL_FV_BURSTS
      p_alloc_quiet :
      assert (!mshr_alloc || ((dram_n_r[mshr_free_idx] == '0) && (host_n_r[mshr_free_idx] == '0)));
`endif
      p_room : assert (!(live_r && room) || mshr_free);
      p_lookup : assert (lookup_mshr_hit == (lookup_alive != '0));
      p_lookup_idx : assert (!lookup_mshr_hit || lookup_alive[lookup_mshr_idx]);

      // One fill per allocation, for its line
      p_fill_once : assert (!fill_fire || (alive_r[fill.mshr] && !filled_r[fill.mshr]));
      p_fill_line :
      assert (!fill_fire || ((fill.laddr == laddr_r[fill.mshr]) && (fill.way == way_r[fill.mshr])
                             && (fill.window == window_r[fill.mshr])
                             && (fill.gen == gen_r[fill.mshr])));
      p_fill_sectors : assert (!fill_fire || ((asked_r[fill.mshr] & ~fill.sectors) == '0));

      // Bursts in flight: none left when a fill leaves, at most two per ID,
      // and read IDs belong to one live MSHR of this bank that has no fill yet
`ifdef RL_FV_BURSTS
      p_ar_id :
      assert (!ar_fire || ((ar.id == HOST_ID_W'({BANK[0], (DRAM_ID_W - 1)'(ar_mshr)}))
                           && alive_r[ar_mshr] && !filled_r[ar_mshr] && !window_r[ar_mshr]
                           && (ar.addr[AXI_ADDR_W-1:LINE_OFF_W] == laddr_r[ar_mshr])));
      p_host_ar_id :
      assert (!host_ar_fire
              || ((host_ar.id == {BANK_W'(BANK), (HOST_ID_W - BANK_W)'(host_ar_mshr)})
                  && alive_r[host_ar_mshr] && !filled_r[host_ar_mshr] && window_r[host_ar_mshr]
                  && (host_ar.addr[AXI_ADDR_W-1:LINE_OFF_W] == laddr_r[host_ar_mshr])));
      p_fill_returned :
      assert (!fill_fire || ((dram_n_r[fill.mshr] == '0) && (host_n_r[fill.mshr] == '0)));
      p_ar_open : assert (!ar_fire || (dram_n_r[ar_mshr] < 2'(QUEUE)));
      p_host_ar_open : assert (!host_ar_fire || (host_n_r[host_ar_mshr] < 2'(QUEUE)));
`endif

      // Write-back entries: reserved only when free, sent once with their
      // own ID, released once, in the cycle after the write response
      p_reserve_free : assert (!wb_reserve || (wb_r[wb_free_idx] == WB_FREE));
      p_wb_room : assert (!(live_r && wb_room) || wb_free);
      p_aw_id :
      assert (!aw_fire || ((aw.id == HOST_ID_W'({BANK[0], (DRAM_ID_W - 1)'(aw_entry)}))
                           && (wb_r[aw_entry] == WB_DATA)
                           && (aw.addr[AXI_ADDR_W-1:LINE_OFF_W] == wb_laddr_r[aw_entry])));
      p_w_sent : assert (!w_fire || (w_count_r != '0));
      p_release_once : assert (!wb_release_valid || release_due_r[wb_release_idx]);
      for (int unsigned e = 0; e < L2_WB; e++) begin
        assert (!release_due_r[e] || (wb_release_valid && (wb_release_idx == L2_WB_W'(e))));
      end
    end
  end

  // Reachability
  always_comb begin
    if (check) begin
      c_two_bursts : cover (ar_fire && (dram_n_r[ar_mshr] == 2'd1));
      c_host_fill : cover (fill_fire && window_r[fill.mshr]);
      c_merge_after_issue : cover (i_merge_valid && (dram_n_r[i_merge_idx] != '0)
                                   && ((i_merge_sectors & ~asked_r[i_merge_idx]) != '0));
      c_reuse : cover (mshr_alloc && (&alive_r[N-1:1]) && filled_r[0]);
      c_wb_release : cover (wb_release_valid && (wb_r[wb_release_idx ^ 1'b1] == WB_SENT));
      c_wb_reuse : cover (wb_release_valid && wb_reserve && (wb_free_idx == wb_release_idx));
      c_all_busy : cover ((&alive_r) && (wb_r[0] != WB_FREE) && (wb_r[1] != WB_FREE));
    end
  end

endmodule
