// L2 write-through unit: window stores and atomics leave for the host here,
// one 4-beat write each, in the order the pipeline pushed them. Every entry
// is one AW and four W beats on the bank's one write ID, and its
// acknowledgment is offered back, in the same order, once its B has returned.
// Line data is kept only until the W beats have left, in a two-line buffer,
// so o_free also counts free lines of that buffer.
module rl_l2_wt
  import rl_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_push_valid,
    input  l2_wt_req_t                   i_push,
    output logic       [L2_WT_CNT_W-1:0] o_free,
    input  logic       [    LADDR_W-1:0] i_lookup_laddr,
    output logic                         o_lookup_hit,
    output logic                         o_ack_valid,
    output l2_wt_ack_t                   o_ack,
    input  logic                         i_ack_take,
    output logic                         o_busy,
    output logic                         o_aw_valid,
    output axi_ax_t                      o_aw,
    input  logic                         i_aw_ready,
    output logic                         o_w_valid,
    output axi_w_t                       o_w,
    input  logic                         i_w_ready,
    input  logic                         i_b_valid,
    // Every B carries this bank's one write ID, checked by assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_b_t                       i_b,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         o_b_ready,
    output logic                         o_err_valid,
    output err_evt_t                     o_err
);

  localparam int unsigned BEATS = LINE_BYTES / AXI_STRB_W;
  localparam int unsigned BEAT_IDX_W = $clog2(BEATS);
  localparam int unsigned PTR_W = $clog2(L2_WT);
  localparam int unsigned LINES = 2;
  localparam int unsigned LINES_CNT_W = $clog2(LINES + 1);

  typedef logic [PTR_W:0] ptr_t;

  typedef struct packed {
    logic [LINE_BYTES-1:0] strb;
    logic [LINE_W-1:0]     data;
  } wt_line_t;

  logic                       live_r;

  logic     [      L2_WT-1:0] pending_r;
  logic     [    LADDR_W-1:0] laddr_r       [L2_WT];
  logic     [      L2_WT-1:0] lookup_match;
  ptr_t                       push_ptr_r;
  ptr_t                       aw_ptr_r;
  logic     [      PTR_W-1:0] b_ptr_r;

  logic                       entries_empty;
  logic     [L2_WT_CNT_W-1:0] entries_used;
  logic     [L2_WT_CNT_W-1:0] entries_free;
  logic     [L2_WT_CNT_W-1:0] lines_free;
  // Read only by assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       entries_full;
  logic                       lines_empty;
  logic                       lines_full;
  logic                       results_full;
  logic     [L2_WT_CNT_W-1:0] results_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [LINES_CNT_W-1:0] lines_used;
  wt_line_t                   push_line;
  wt_line_t                   head_line;

  logic                       aw_bypass;
  logic     [    LADDR_W-1:0] aw_laddr;
  logic                       aw_load;
  logic                       aw_fire;
  logic                       aw_valid_r;
  axi_ax_t                    aw_r;

  logic     [L2_WT_CNT_W-1:0] w_due_r;
  logic                       w_load;
  logic                       w_done;
  logic                       w_valid_r;
  axi_w_t                     w_r;
  logic     [ BEAT_IDX_W-1:0] beat_r;

  logic                       b_fire;
  logic                       b_err;
  logic                       results_empty;
  logic                       err_valid_r;
  logic     [    PADDR_W-1:0] err_addr_r;

  // Ready outputs stay low through reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // Entries: responses wait in push order until their acknowledgment is taken
  rl_fifo #(
      .WIDTH($bits(l2_wt_rsp_t)),
      .DEPTH(L2_WT)
  ) u_rsp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push_valid),
      .i_data (i_push.rsp),
      .i_pop  (i_ack_take),
      .o_data (o_ack.rsp),
      .o_empty(entries_empty),
      .o_full (entries_full),
      .o_count(entries_used)
  );

  // Line data until the last W beat is loaded
  assign push_line.strb = i_push.strb;
  assign push_line.data = i_push.data;

  rl_fifo #(
      .WIDTH($bits(wt_line_t)),
      .DEPTH(LINES)
  ) u_line_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push_valid),
      .i_data (push_line),
      .i_pop  (w_done),
      .o_data (head_line),
      .o_empty(lines_empty),
      .o_full (lines_full),
      .o_count(lines_used)
  );

  // Free entries, limited by free lines
  assign entries_free = L2_WT_CNT_W'(L2_WT) - entries_used;
  assign lines_free   = L2_WT_CNT_W'(LINES) - L2_WT_CNT_W'(lines_used);
  assign o_free       = (lines_free < entries_free) ? lines_free : entries_free;
  assign o_busy       = !entries_empty;

  // Line addresses and lookup, queued or waiting for B
  always_ff @(posedge i_clk) begin
    if (i_push_valid) begin
      laddr_r[push_ptr_r[PTR_W-1:0]] <= i_push.laddr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r  <= '0;
      push_ptr_r <= '0;
      b_ptr_r    <= '0;
    end else begin
      for (int unsigned entry = 0; entry < L2_WT; entry++) begin
        if (i_push_valid && (push_ptr_r[PTR_W-1:0] == PTR_W'(entry))) begin
          pending_r[entry] <= 1'b1;
        end else if (b_fire && (b_ptr_r == PTR_W'(entry))) begin
          pending_r[entry] <= 1'b0;
        end
      end
      if (i_push_valid) begin
        push_ptr_r <= push_ptr_r + 1'b1;
      end
      if (b_fire) begin
        b_ptr_r <= b_ptr_r + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < L2_WT; entry++) begin
      lookup_match[entry] = pending_r[entry] && (laddr_r[entry] == i_lookup_laddr);
    end
  end

  assign o_lookup_hit = |lookup_match;

  // Write address channel. An entry pushed while no older one waits for its
  // AW loads the AW register straight from the push.
  assign aw_bypass = (aw_ptr_r == push_ptr_r);
  assign aw_load = (!aw_bypass || i_push_valid) && (!aw_valid_r || i_aw_ready);
  assign aw_laddr = aw_bypass ? i_push.laddr : laddr_r[aw_ptr_r[PTR_W-1:0]];
  assign aw_fire = aw_valid_r && i_aw_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_ptr_r   <= '0;
    end else begin
      if (aw_load) begin
        aw_valid_r <= 1'b1;
        aw_ptr_r   <= aw_ptr_r + 1'b1;
      end else if (aw_fire) begin
        aw_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_r.id    <= {BANK_W'(BANK), (HOST_ID_W - BANK_W)'(0)};
      aw_r.addr  <= {aw_laddr, LINE_OFF_W'(0)};
      aw_r.len   <= 8'(BEATS - 1);
      aw_r.size  <= AXI_SIZE_32B;
      aw_r.burst <= AXI_BURST_INCR;
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw       = aw_r;

  // Write data channel, a burst only after its AW was accepted
  assign w_load     = (w_due_r != '0) && (!w_valid_r || i_w_ready);
  assign w_done     = w_load && (beat_r == BEAT_IDX_W'(BEATS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_due_r   <= '0;
      w_valid_r <= 1'b0;
      beat_r    <= '0;
    end else begin
      w_due_r <= w_due_r + L2_WT_CNT_W'(aw_fire) - L2_WT_CNT_W'(w_done);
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
      w_r.data <= head_line.data[beat_r*AXI_DATA_W+:AXI_DATA_W];
      w_r.strb <= head_line.strb[beat_r*AXI_STRB_W+:AXI_STRB_W];
      w_r.last <= (beat_r == BEAT_IDX_W'(BEATS - 1));
    end
  end

  assign o_w_valid = w_valid_r;
  assign o_w       = w_r;

  // Write responses, in order, kept until the acknowledgment is taken
  assign o_b_ready = live_r;
  assign b_fire    = i_b_valid && o_b_ready;
  assign b_err     = (i_b.resp != AXI_RESP_OKAY);

  rl_fifo #(
      .WIDTH(1),
      .DEPTH(L2_WT)
  ) u_result_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (b_fire),
      .i_data (b_err),
      .i_pop  (i_ack_take),
      .o_data (o_ack.err),
      .o_empty(results_empty),
      .o_full (results_full),
      .o_count(results_count)
  );

  assign o_ack_valid = !results_empty;

  // Error event with the line address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= b_fire && b_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_fire) begin
      err_addr_r <= {laddr_r[b_ptr_r], LINE_OFF_W'(0)};
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err.cause = ERR_HOST_WR;
  assign o_err.addr  = err_addr_r;

`ifndef SYNTHESIS
  logic [ BEAT_IDX_W-1:0] w_sent_r;
  logic [L2_WT_CNT_W-1:0] w_open_r;
  logic [L2_WT_CNT_W-1:0] b_due_r;

  // Beats seen on W, bursts whose AW left but not their WLAST, and bursts
  // complete on W still waiting for B
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_sent_r <= '0;
      w_open_r <= '0;
      b_due_r  <= '0;
    end else begin
      if (o_w_valid && i_w_ready) begin
        w_sent_r <= w_sent_r + 1'b1;
      end
      w_open_r <= w_open_r + L2_WT_CNT_W'(aw_fire)
                  - L2_WT_CNT_W'(o_w_valid && i_w_ready && o_w.last);
      b_due_r <= b_due_r + L2_WT_CNT_W'(o_w_valid && i_w_ready && o_w.last) - L2_WT_CNT_W'(b_fire);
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

  // The acknowledgment follows the same rules as a channel
  rl_axi_check #(
      .WIDTH($bits(l2_wt_ack_t))
  ) u_ack_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_ack_valid),
      .i_ready  (i_ack_take),
      .i_payload(o_ack)
  );

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> (o_free != '0))
  else $error("rl_l2_wt: push with no free entry or line");

  a_ack_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ack_take |-> o_ack_valid)
  else $error("rl_l2_wt: acknowledgment taken while none is offered");

  a_wlast_on_fourth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && i_w_ready |-> (o_w.last == (w_sent_r == BEAT_IDX_W'(BEATS - 1))))
  else $error("rl_l2_wt: WLAST not on the fourth beat of a burst");

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_w_valid && i_w_ready |-> (w_open_r != '0))
  else $error("rl_l2_wt: W beat without an accepted AW");

  a_b_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_b_valid |-> (i_b.id == {BANK_W'(BANK), (HOST_ID_W - BANK_W)'(0)}) && (b_due_r != '0)
                  && pending_r[b_ptr_r])
  else $error("rl_l2_wt: B for a write-through that is not outstanding");

  a_lines_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_load |-> !lines_empty)
  else $error("rl_l2_wt: W beat loaded with no line data");

  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (32'(entries_used) <= L2_WT) && (32'(lines_used) <= 32'(entries_used))
    && (32'(results_count) <= 32'(entries_used)) && (32'(w_due_r) <= 32'(lines_used)))
  else $error("rl_l2_wt: entry counts out of order");

  a_err_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_err_valid))
  else $error("rl_l2_wt: unknown error event");

  // Write-through order: AWs leave in push order, and acknowledgments come
  // back in push order, each with its own response and its own B's error
  logic       [LADDR_W-1:0] ref_aw_q   [$];
  l2_wt_rsp_t               ref_rsp_q  [$];
  logic                     ref_b_err_q[$];
  logic                     ref_aw_ok;
  logic                     ref_ack_ok;
  logic                     ack_take;

  assign ack_take = o_ack_valid && i_ack_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_aw_q.delete();
      ref_rsp_q.delete();
      ref_b_err_q.delete();
    end else begin
      if (aw_fire && (ref_aw_q.size() != 0)) begin
        void'(ref_aw_q.pop_front());
      end
      if (ack_take && (ref_rsp_q.size() != 0)) begin
        void'(ref_rsp_q.pop_front());
      end
      if (ack_take && (ref_b_err_q.size() != 0)) begin
        void'(ref_b_err_q.pop_front());
      end
      if (i_push_valid) begin
        ref_aw_q.push_back(i_push.laddr);
        ref_rsp_q.push_back(i_push.rsp);
      end
      if (b_fire) begin
        ref_b_err_q.push_back(i_b.resp != AXI_RESP_OKAY);
      end
    end
  end

  always_comb begin
    ref_aw_ok  = (ref_aw_q.size() != 0) && (o_aw.addr[AXI_ADDR_W-1:LINE_OFF_W] == ref_aw_q[0]);
    ref_ack_ok = (ref_rsp_q.size() != 0) && (ref_b_err_q.size() != 0)
                 && (o_ack.rsp == ref_rsp_q[0]) && (o_ack.err == ref_b_err_q[0]);
  end

  a_aw_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_fire |-> ref_aw_ok)
  else $error("rl_l2_wt: write-through AW out of push order");

  a_ack_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack_valid |-> ref_ack_ok)
  else $error("rl_l2_wt: acknowledgment out of push order or before its B");
`endif

endmodule
