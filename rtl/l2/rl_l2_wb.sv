// L2 write-back buffer: dirty victims wait here for their AXI write burst.
// An entry is reserved when its miss allocates, filled when the victim line
// arrives, then sends one AW and four W beats in arrival order. It stays
// visible to lookups until its write response returns.
module rl_l2_wb
  import rl_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_live,
    input  logic        [LADDR_W-1:0] i_lookup_laddr,
    output logic                      o_lookup_hit,
    output logic        [L2_WB_W-1:0] o_lookup_idx,
    output logic                      o_free,
    output logic        [L2_WB_W-1:0] o_free_idx,
    input  logic                      i_reserve,
    input  logic                      i_data_valid,
    input  l2_wb_data_t               i_data,
    output logic                      o_release_valid,
    output logic        [L2_WB_W-1:0] o_release_idx,
    output logic                      o_aw_valid,
    output axi_ax_t                   o_aw,
    input  logic                      i_aw_ready,
    output logic                      o_w_valid,
    output axi_w_t                    o_w,
    input  logic                      i_w_ready,
    input  logic                      i_b_valid,
    input  axi_b_t                    i_b,
    output logic                      o_b_ready,
    output logic                      o_err_valid,
    output logic        [LADDR_W-1:0] o_err_laddr
);

  localparam int unsigned BEATS = LINE_BYTES / AXI_STRB_W;
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS);
  localparam int unsigned FIFO_CNT_W = $clog2(L2_WB + 1);

  typedef enum logic [1:0] {
    WB_FREE,
    WB_RESERVED,
    WB_READY,
    WB_ISSUED
  } wb_state_e;

  wb_state_e                  state_r         [L2_WB];
  wb_state_e                  state_nxt       [L2_WB];
  logic      [   LADDR_W-1:0] laddr_r         [L2_WB];
  logic      [LINE_BYTES-1:0] strb_r          [L2_WB];
  logic      [    LINE_W-1:0] data_r          [L2_WB];

  logic      [     L2_WB-1:0] lookup_match;
  logic      [     L2_WB-1:0] reserve_hit;
  logic      [     L2_WB-1:0] data_hit;
  logic      [     L2_WB-1:0] issue_hit;
  logic      [     L2_WB-1:0] b_hit;

  logic                       issue_empty;
  logic      [   L2_WB_W-1:0] issue_idx;
  logic                       aw_load;
  logic                       aw_valid_r;
  axi_ax_t                    aw_r;
  logic                       aw_fire;

  logic                       order_empty;
  logic      [   L2_WB_W-1:0] order_idx;
  logic                       w_load;
  logic                       w_valid_r;
  axi_w_t                     w_r;
  logic      [BEAT_IDX_W-1:0] beat_r;
  logic                       w_done;

  // Queue counts and full flags are read only by assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       issue_full;
  logic      [FIFO_CNT_W-1:0] issue_count;
  logic                       order_full;
  logic      [FIFO_CNT_W-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                       b_fire;
  logic      [   L2_WB_W-1:0] b_idx;
  logic                       release_valid_r;
  logic      [   L2_WB_W-1:0] release_idx_r;
  logic                       err_valid_r;
  logic      [   LADDR_W-1:0] err_laddr_r;

  // Lookup and free entry
  always_comb begin
    o_lookup_idx = '0;
    o_free_idx   = '0;
    for (int unsigned entry = 0; entry < L2_WB; entry++) begin
      lookup_match[entry] = ((state_r[entry] == WB_READY) || (state_r[entry] == WB_ISSUED))
                            && (laddr_r[entry] == i_lookup_laddr);
      if (lookup_match[entry]) begin
        o_lookup_idx |= L2_WB_W'(entry);
      end
    end
    for (int entry = L2_WB - 1; entry >= 0; entry--) begin
      if (state_r[entry] == WB_FREE) begin
        o_free_idx = L2_WB_W'(entry);
      end
    end
  end

  assign o_lookup_hit = |lookup_match;

  always_comb begin
    o_free = 1'b0;
    for (int unsigned entry = 0; entry < L2_WB; entry++) begin
      o_free |= (state_r[entry] == WB_FREE);
    end
    o_free &= i_live;
  end

  // Entry state
  assign b_fire = i_b_valid && o_b_ready;
  assign b_idx  = i_b.id[L2_WB_W-1:0];

  always_comb begin
    for (int unsigned entry = 0; entry < L2_WB; entry++) begin
      reserve_hit[entry] = i_reserve && (o_free_idx == L2_WB_W'(entry));
      data_hit[entry]    = i_data_valid && (i_data.idx == L2_WB_W'(entry));
      issue_hit[entry]   = aw_load && (issue_idx == L2_WB_W'(entry));
      b_hit[entry]       = b_fire && (b_idx == L2_WB_W'(entry));
      state_nxt[entry]   = state_r[entry];
      if (reserve_hit[entry]) begin
        state_nxt[entry] = WB_RESERVED;
      end else if (data_hit[entry]) begin
        state_nxt[entry] = WB_READY;
      end else if (issue_hit[entry]) begin
        state_nxt[entry] = WB_ISSUED;
      end else if (b_hit[entry]) begin
        state_nxt[entry] = WB_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned entry = 0; entry < L2_WB; entry++) begin
        state_r[entry] <= WB_FREE;
      end
    end else begin
      for (int unsigned entry = 0; entry < L2_WB; entry++) begin
        state_r[entry] <= state_nxt[entry];
      end
    end
  end

  // Victim line storage, not reset
  always_ff @(posedge i_clk) begin
    for (int unsigned entry = 0; entry < L2_WB; entry++) begin
      if (data_hit[entry]) begin
        laddr_r[entry] <= i_data.laddr;
        strb_r[entry]  <= i_data.strb;
        data_r[entry]  <= i_data.data;
      end
    end
  end

  // Write address channel
  rl_fifo #(
      .WIDTH(L2_WB_W),
      .DEPTH(L2_WB)
  ) u_issue_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_data_valid),
      .i_data (i_data.idx),
      .i_pop  (aw_load),
      .o_data (issue_idx),
      .o_empty(issue_empty),
      .o_full (issue_full),
      .o_count(issue_count)
  );

  assign aw_load = !issue_empty && (!aw_valid_r || i_aw_ready);
  assign aw_fire = aw_valid_r && i_aw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_load) begin
      aw_valid_r <= 1'b1;
    end else if (aw_fire) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_r.id    <= HOST_ID_W'({BANK[0], (DRAM_ID_W - 1)'(issue_idx)});
      aw_r.addr  <= {laddr_r[issue_idx], LINE_OFF_W'(0)};
      aw_r.len   <= 8'(BEATS - 1);
      aw_r.size  <= AXI_SIZE_32B;
      aw_r.burst <= AXI_BURST_INCR;
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw       = aw_r;

  // Write data channel, in the order the addresses left
  rl_fifo #(
      .WIDTH(L2_WB_W),
      .DEPTH(L2_WB)
  ) u_order_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_fire),
      .i_data (aw_r.id[L2_WB_W-1:0]),
      .i_pop  (w_done),
      .o_data (order_idx),
      .o_empty(order_empty),
      .o_full (order_full),
      .o_count(order_count)
  );

  assign w_load = !order_empty && (!w_valid_r || i_w_ready);
  assign w_done = w_load && (beat_r == BEAT_IDX_W'(BEATS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      beat_r    <= '0;
    end else begin
      if (w_load) begin
        w_valid_r <= 1'b1;
        beat_r    <= beat_r + 1'b1;
      end else if (i_w_ready) begin
        w_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      w_r.data <= data_r[order_idx][beat_r*AXI_DATA_W+:AXI_DATA_W];
      w_r.strb <= strb_r[order_idx][beat_r*AXI_STRB_W+:AXI_STRB_W];
      w_r.last <= (beat_r == BEAT_IDX_W'(BEATS - 1));
    end
  end

  assign o_w_valid = w_valid_r;
  assign o_w       = w_r;

  // Write response, release and error
  assign o_b_ready = i_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_valid_r <= 1'b0;
      err_valid_r     <= 1'b0;
    end else begin
      release_valid_r <= b_fire;
      err_valid_r     <= b_fire && (i_b.resp != AXI_RESP_OKAY);
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_fire) begin
      release_idx_r <= b_idx;
      err_laddr_r   <= laddr_r[b_idx];
    end
  end

  assign o_release_valid = release_valid_r;
  assign o_release_idx   = release_idx_r;
  assign o_err_valid     = err_valid_r;
  assign o_err_laddr     = err_laddr_r;

`ifndef SYNTHESIS
  logic [BEAT_IDX_W-1:0] w_sent_r;
  logic [  FIFO_CNT_W:0] w_bursts_open_r;

  // Beats seen on W and bursts opened by AW but not yet closed by WLAST
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_sent_r        <= '0;
      w_bursts_open_r <= '0;
    end else begin
      if (o_w_valid && i_w_ready) begin
        w_sent_r <= w_sent_r + 1'b1;
      end
      w_bursts_open_r <= w_bursts_open_r + (FIFO_CNT_W + 1)'(aw_fire)
                         - (FIFO_CNT_W + 1)'(o_w_valid && i_w_ready && o_w.last);
    end
  end

  rl_axi_check #(
      .WIDTH($bits(axi_ax_t))
  ) u_aw_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_aw_valid),
      .i_ready  (i_aw_ready),
      .i_payload(o_aw)
  );

  rl_axi_check #(
      .WIDTH($bits(axi_w_t))
  ) u_w_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_w_valid),
      .i_ready  (i_w_ready),
      .i_payload(o_w)
  );

  a_wlast_on_fourth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && i_w_ready |-> (o_w.last == (w_sent_r == BEAT_IDX_W'(BEATS - 1))))
  else $error("rl_l2_wb: WLAST not on the fourth beat of a burst");

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && i_w_ready |-> (w_bursts_open_r != '0))
  else $error("rl_l2_wb: W beat without an accepted AW");

  a_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> o_free)
  else $error("rl_l2_wb: reservation with no free entry");

  a_data_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_data_valid |-> (state_r[i_data.idx] == WB_RESERVED))
  else $error("rl_l2_wb: victim data for an entry that was not reserved");

  a_b_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_b_valid |-> (i_b.id[DRAM_ID_W-1] == BANK[0]) && (i_b.id[DRAM_ID_W-2:L2_WB_W] == '0)
                  && (state_r[b_idx] == WB_ISSUED))
  else $error("rl_l2_wb: B for a write that is not outstanding");

  a_lookup_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(lookup_match))
  else $error("rl_l2_wb: two write-back entries hold one line");

  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_data_valid && issue_full) && !(aw_fire && order_full))
  else $error("rl_l2_wb: order queue overflow");

  // Shadow of every entry for the release checks: held from reservation to
  // its write response, a write in flight from AW to B, and a release due in
  // the cycle after the B
  logic [L2_WB-1:0] held_r;
  logic [L2_WB-1:0] aw_open_r;
  logic [L2_WB-1:0] release_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r        <= '0;
      aw_open_r     <= '0;
      release_due_r <= '0;
    end else begin
      for (int unsigned entry = 0; entry < L2_WB; entry++) begin
        release_due_r[entry] <= b_fire && (b_idx == L2_WB_W'(entry));
        if (b_fire && (b_idx == L2_WB_W'(entry))) begin
          held_r[entry]    <= 1'b0;
          aw_open_r[entry] <= 1'b0;
        end
        if (aw_fire && (aw_r.id[L2_WB_W-1:0] == L2_WB_W'(entry))) begin
          aw_open_r[entry] <= 1'b1;
        end
        if (i_reserve && (o_free_idx == L2_WB_W'(entry))) begin
          held_r[entry] <= 1'b1;
        end
      end
    end
  end

  a_reserve_unheld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> !held_r[o_free_idx])
  else $error("rl_l2_wb: entry reserved twice");

  a_free_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_live && !(&held_r) |-> o_free)
  else $error("rl_l2_wb: a released entry is not offered for reservation");

  a_aw_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_fire |-> held_r[aw_r.id[L2_WB_W-1:0]] && !aw_open_r[aw_r.id[L2_WB_W-1:0]])
  else $error("rl_l2_wb: write ID sent while a write of that ID is in flight");

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_release_valid |-> release_due_r[o_release_idx])
  else $error("rl_l2_wb: release without a write response");

  a_release_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (release_due_r != '0) |-> o_release_valid && release_due_r[o_release_idx])
  else $error("rl_l2_wb: write response without its release");
`endif


  // Size set checks
  if (L2_WB_W > DRAM_ID_W - 1) begin : g_bad_id
    $error("rl_l2_wb: the write-back index does not fit the AXI ID");
  end

endmodule
