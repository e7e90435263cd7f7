// The four banks onto the one host manager port. AR and AW are granted round
// robin, W follows the order in which AWs were granted, one whole burst at a
// time, and R and B go back to the bank named by ID bits 6 and 5. Every
// channel passes one register slice, so the host port's valids and payloads
// come from flops.
module rl_sys_host
  import rl_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // Banks
    input  logic    [N_BANK-1:0] i_bank_ar_valid,
    input  axi_ax_t [N_BANK-1:0] i_bank_ar,
    output logic    [N_BANK-1:0] o_bank_ar_ready,
    output logic    [N_BANK-1:0] o_bank_r_valid,
    output axi_r_t               o_bank_r,
    input  logic    [N_BANK-1:0] i_bank_r_ready,
    input  logic    [N_BANK-1:0] i_bank_aw_valid,
    input  axi_ax_t [N_BANK-1:0] i_bank_aw,
    output logic    [N_BANK-1:0] o_bank_aw_ready,
    input  logic    [N_BANK-1:0] i_bank_w_valid,
    input  axi_w_t  [N_BANK-1:0] i_bank_w,
    output logic    [N_BANK-1:0] o_bank_w_ready,
    output logic    [N_BANK-1:0] o_bank_b_valid,
    output axi_b_t               o_bank_b,
    input  logic    [N_BANK-1:0] i_bank_b_ready,
    // Host manager port
    output logic                 o_host_ar_valid,
    output axi_ax_t              o_host_ar,
    input  logic                 i_host_ar_ready,
    input  logic                 i_host_r_valid,
    input  axi_r_t               i_host_r,
    output logic                 o_host_r_ready,
    output logic                 o_host_aw_valid,
    output axi_ax_t              o_host_aw,
    input  logic                 i_host_aw_ready,
    output logic                 o_host_w_valid,
    output axi_w_t               o_host_w,
    input  logic                 i_host_w_ready,
    input  logic                 i_host_b_valid,
    input  axi_b_t               i_host_b,
    output logic                 o_host_b_ready
);

  localparam int unsigned BANK_ID_LSB = HOST_ID_W - BANK_W;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);

  logic                      live_r;

  logic    [     N_BANK-1:0] ar_grant;
  logic    [     BANK_W-1:0] ar_idx;
  logic                      ar_any;
  logic                      ar_load;
  logic                      ar_valid_r;
  axi_ax_t                   ar_r;

  logic    [     N_BANK-1:0] aw_grant;
  logic    [     BANK_W-1:0] aw_idx;
  logic                      aw_any;
  logic                      aw_load;
  logic                      aw_valid_r;
  axi_ax_t                   aw_r;

  logic                      order_empty;
  logic                      order_full;
  logic    [     BANK_W-1:0] w_idx;
  logic                      w_load;
  logic                      w_done;
  logic                      w_valid_r;
  axi_w_t                    w_r;

  logic                      r_valid_r;
  axi_r_t                    r_r;
  logic    [     BANK_W-1:0] r_dst;
  logic                      r_drain;
  logic                      b_valid_r;
  axi_b_t                    b_r;
  logic    [     BANK_W-1:0] b_dst;
  logic                      b_drain;

  // Only empty and full of the order queue are needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ORDER_CNT_W-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Readies stay low through reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // Read address
  rl_arb_rr_age #(
      .N        (N_BANK),
      .AGE_LIMIT(XBAR_AGE_LIMIT)
  ) u_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_bank_ar_valid),
      .i_advance  (ar_load),
      .o_grant    (ar_grant),
      .o_grant_idx(ar_idx),
      .o_valid    (ar_any)
  );

  assign ar_load         = live_r && ar_any && (!ar_valid_r || i_host_ar_ready);
  assign o_bank_ar_ready = ar_load ? ar_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= 1'b1;
    end else if (i_host_ar_ready) begin
      ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      ar_r <= i_bank_ar[ar_idx];
    end
  end

  assign o_host_ar_valid = ar_valid_r;
  assign o_host_ar       = ar_r;

  // Write address, remembering which bank owes the data
  rl_arb_rr_age #(
      .N        (N_BANK),
      .AGE_LIMIT(XBAR_AGE_LIMIT)
  ) u_aw_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_bank_aw_valid),
      .i_advance  (aw_load),
      .o_grant    (aw_grant),
      .o_grant_idx(aw_idx),
      .o_valid    (aw_any)
  );

  assign aw_load         = live_r && aw_any && !order_full && (!aw_valid_r || i_host_aw_ready);
  assign o_bank_aw_ready = aw_load ? aw_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (aw_load) begin
      aw_valid_r <= 1'b1;
    end else if (i_host_aw_ready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_r <= i_bank_aw[aw_idx];
    end
  end

  assign o_host_aw_valid = aw_valid_r;
  assign o_host_aw       = aw_r;

  rl_fifo #(
      .WIDTH(BANK_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_load),
      .i_data (aw_idx),
      .i_pop  (w_done),
      .o_data (w_idx),
      .o_empty(order_empty),
      .o_full (order_full),
      .o_count(order_count)
  );

  // Write data of the oldest granted burst
  assign w_load         = !order_empty && i_bank_w_valid[w_idx] && (!w_valid_r || i_host_w_ready);
  assign w_done         = w_load && i_bank_w[w_idx].last;
  assign o_bank_w_ready = w_load ? (N_BANK'(1) << w_idx) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else if (w_load) begin
      w_valid_r <= 1'b1;
    end else if (i_host_w_ready) begin
      w_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      w_r <= i_bank_w[w_idx];
    end
  end

  assign o_host_w_valid = w_valid_r;
  assign o_host_w       = w_r;

  // Read data back to its bank
  assign r_dst          = r_r.id[BANK_ID_LSB+:BANK_W];
  assign r_drain        = r_valid_r && i_bank_r_ready[r_dst];
  assign o_host_r_ready = live_r && (!r_valid_r || i_bank_r_ready[r_dst]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else if (i_host_r_valid && o_host_r_ready) begin
      r_valid_r <= 1'b1;
    end else if (r_drain) begin
      r_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_host_r_valid && o_host_r_ready) begin
      r_r <= i_host_r;
    end
  end

  assign o_bank_r_valid = r_valid_r ? (N_BANK'(1) << r_dst) : '0;
  assign o_bank_r       = r_r;

  // Write response back to its bank
  assign b_dst          = b_r.id[BANK_ID_LSB+:BANK_W];
  assign b_drain        = b_valid_r && i_bank_b_ready[b_dst];
  assign o_host_b_ready = live_r && (!b_valid_r || i_bank_b_ready[b_dst]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (i_host_b_valid && o_host_b_ready) begin
      b_valid_r <= 1'b1;
    end else if (b_drain) begin
      b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_host_b_valid && o_host_b_ready) begin
      b_r <= i_host_b;
    end
  end

  assign o_bank_b_valid = b_valid_r ? (N_BANK'(1) << b_dst) : '0;
  assign o_bank_b       = b_r;

  // Host port channels
  rl_axi_check #(
      .WIDTH($bits(axi_ax_t))
  ) u_host_ar_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_host_ar_valid),
      .i_ready  (i_host_ar_ready),
      .i_payload(o_host_ar)
  );

  rl_axi_check #(
      .WIDTH($bits(axi_ax_t))
  ) u_host_aw_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_host_aw_valid),
      .i_ready  (i_host_aw_ready),
      .i_payload(o_host_aw)
  );

  rl_axi_check #(
      .WIDTH($bits(axi_w_t))
  ) u_host_w_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_host_w_valid),
      .i_ready  (i_host_w_ready),
      .i_payload(o_host_w)
  );

`ifndef SYNTHESIS
  // Bank channels of the last cycle, for the stability checks
  logic    [N_BANK-1:0] bank_ar_wait_r;
  logic    [N_BANK-1:0] bank_aw_wait_r;
  logic    [N_BANK-1:0] bank_w_wait_r;
  axi_ax_t [N_BANK-1:0] bank_ar_last_r;
  axi_ax_t [N_BANK-1:0] bank_aw_last_r;
  axi_w_t  [N_BANK-1:0] bank_w_last_r;
  logic    [N_BANK-1:0] bank_ar_moved;
  logic    [N_BANK-1:0] bank_aw_moved;
  logic    [N_BANK-1:0] bank_w_moved;
  logic    [N_BANK-1:0] bank_ar_foreign;
  logic    [N_BANK-1:0] bank_aw_foreign;
  logic                 in_burst_r;
  logic    [BANK_W-1:0] burst_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_ar_wait_r <= '0;
      bank_aw_wait_r <= '0;
      bank_w_wait_r  <= '0;
    end else begin
      bank_ar_wait_r <= i_bank_ar_valid & ~o_bank_ar_ready;
      bank_aw_wait_r <= i_bank_aw_valid & ~o_bank_aw_ready;
      bank_w_wait_r  <= i_bank_w_valid & ~o_bank_w_ready;
    end
    bank_ar_last_r <= i_bank_ar;
    bank_aw_last_r <= i_bank_aw;
    bank_w_last_r  <= i_bank_w;
  end

  always_comb begin
    for (int unsigned bank = 0; bank < N_BANK; bank++) begin
      bank_ar_moved[bank]   = bank_ar_wait_r[bank]
          && (!i_bank_ar_valid[bank] || (i_bank_ar[bank] != bank_ar_last_r[bank]));
      bank_aw_moved[bank]   = bank_aw_wait_r[bank]
          && (!i_bank_aw_valid[bank] || (i_bank_aw[bank] != bank_aw_last_r[bank]));
      bank_w_moved[bank]    = bank_w_wait_r[bank]
          && (!i_bank_w_valid[bank] || (i_bank_w[bank] != bank_w_last_r[bank]));
      bank_ar_foreign[bank] = i_bank_ar_valid[bank]
          && (i_bank_ar[bank].id[BANK_ID_LSB+:BANK_W] != BANK_W'(bank));
      bank_aw_foreign[bank] = i_bank_aw_valid[bank]
          && (i_bank_aw[bank].id[BANK_ID_LSB+:BANK_W] != BANK_W'(bank));
    end
  end

  // Bank of the host W burst under way
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_burst_r   <= 1'b0;
      burst_bank_r <= '0;
    end else if (w_load) begin
      in_burst_r   <= !i_bank_w[w_idx].last;
      burst_bank_r <= w_idx;
    end
  end

  a_bank_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bank_r_valid & ~i_bank_r_ready) != '0 |=> $stable(
      o_bank_r_valid
  ) && $stable(
      o_bank_r
  ))
  else $error("rl_sys_host: R changed before its bank took it");

  a_bank_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bank_b_valid & ~i_bank_b_ready) != '0 |=> $stable(
      o_bank_b_valid
  ) && $stable(
      o_bank_b
  ))
  else $error("rl_sys_host: B changed before its bank took it");

  a_bank_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_ar_moved == '0)
  else $error("rl_sys_host: a bank dropped or changed AR before it was taken");

  a_bank_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_aw_moved == '0)
  else $error("rl_sys_host: a bank dropped or changed AW before it was taken");

  a_bank_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_w_moved == '0)
  else $error("rl_sys_host: a bank dropped or changed W before it was taken");

  a_bank_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bank_ar_foreign == '0) && (bank_aw_foreign == '0))
  else $error("rl_sys_host: a bank's AR or AW ID does not name the bank");

  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_bank_ar_ready
  ) && $onehot0(
      o_bank_aw_ready
  ) && $onehot0(
      o_bank_w_ready
  ))
  else $error("rl_sys_host: two banks granted on one channel");

  a_w_follows_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_bank_w_ready != '0) |-> !order_empty)
  else $error("rl_sys_host: W taken with no write address waiting for it");

  a_w_not_interleaved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_load && in_burst_r |-> (w_idx == burst_bank_r))
  else $error("rl_sys_host: W beats of two bursts interleaved");

  a_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (o_bank_ar_ready == '0) && (o_bank_aw_ready == '0)
                                                && (o_bank_w_ready == '0)
                                                && !o_host_r_ready && !o_host_b_ready)
  else $error("rl_sys_host: ready raised during reset");

  a_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_host_ar_valid && !o_host_aw_valid
                                                && !o_host_w_valid && (o_bank_r_valid == '0)
                                                && (o_bank_b_valid == '0))
  else $error("rl_sys_host: valid raised during reset");
`endif

endmodule
