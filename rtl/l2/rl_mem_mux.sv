// Two L2 banks onto one DRAM port. AR and AW alternate between the banks,
// W follows the order in which AWs were taken, and R and B go back to the
// bank named by ID bit 5. Every channel has a one-entry register slice.
module rl_mem_mux
  import rl_pkg::*;
(
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic    [1:0] i_ar_valid,
    input  axi_ax_t [1:0] i_ar,
    output logic    [1:0] o_ar_ready,
    output logic    [1:0] o_r_valid,
    output axi_r_t        o_r,
    input  logic    [1:0] i_r_ready,
    input  logic    [1:0] i_aw_valid,
    input  axi_ax_t [1:0] i_aw,
    output logic    [1:0] o_aw_ready,
    input  logic    [1:0] i_w_valid,
    input  axi_w_t  [1:0] i_w,
    output logic    [1:0] o_w_ready,
    output logic    [1:0] o_b_valid,
    output axi_b_t        o_b,
    input  logic    [1:0] i_b_ready,
    output logic          o_m_ar_valid,
    output axi_ax_t       o_m_ar,
    input  logic          i_m_ar_ready,
    input  logic          i_m_r_valid,
    input  axi_r_t        i_m_r,
    output logic          o_m_r_ready,
    output logic          o_m_aw_valid,
    output axi_ax_t       o_m_aw,
    input  logic          i_m_aw_ready,
    output logic          o_m_w_valid,
    output axi_w_t        o_m_w,
    input  logic          i_m_w_ready,
    input  logic          i_m_b_valid,
    input  axi_b_t        i_m_b,
    output logic          o_m_b_ready
);

  localparam int unsigned N_SOURCE = 2;
  localparam int unsigned BANK_ID_BIT = DRAM_ID_W - 1;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);

  logic                      live_r;

  logic    [   N_SOURCE-1:0] ar_grant;
  logic                      ar_idx;
  logic                      ar_any;
  logic                      ar_load;
  logic                      m_ar_valid_r;
  axi_ax_t                   m_ar_r;

  logic    [   N_SOURCE-1:0] aw_grant;
  logic                      aw_idx;
  logic                      aw_any;
  logic                      aw_load;
  logic                      m_aw_valid_r;
  axi_ax_t                   m_aw_r;

  logic                      order_empty;
  logic                      order_full;
  logic                      w_idx;
  logic                      w_load;
  logic                      w_done;
  logic                      m_w_valid_r;
  axi_w_t                    m_w_r;

  logic                      r_valid_r;
  axi_r_t                    r_r;
  logic                      r_dst;
  logic                      r_drain;
  logic                      b_valid_r;
  axi_b_t                    b_b_r;
  logic                      b_dst;
  logic                      b_drain;

  // Only empty and full of the order queue are needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ORDER_CNT_W-1:0] order_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Ready outputs stay low through reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // Read address
  rl_arb_rr_age #(
      .N        (N_SOURCE),
      .AGE_LIMIT(XBAR_AGE_LIMIT)
  ) u_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_ar_valid),
      .i_advance  (ar_load),
      .o_grant    (ar_grant),
      .o_grant_idx(ar_idx),
      .o_valid    (ar_any)
  );

  assign ar_load    = live_r && ar_any && (!m_ar_valid_r || i_m_ar_ready);
  assign o_ar_ready = ar_load ? ar_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_ar_valid_r <= 1'b0;
    end else if (ar_load) begin
      m_ar_valid_r <= 1'b1;
    end else if (i_m_ar_ready) begin
      m_ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      m_ar_r <= i_ar[ar_idx];
    end
  end

  assign o_m_ar_valid = m_ar_valid_r;
  assign o_m_ar       = m_ar_r;

  // Write address, remembering which bank owes the data
  rl_arb_rr_age #(
      .N        (N_SOURCE),
      .AGE_LIMIT(XBAR_AGE_LIMIT)
  ) u_aw_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_aw_valid),
      .i_advance  (aw_load),
      .o_grant    (aw_grant),
      .o_grant_idx(aw_idx),
      .o_valid    (aw_any)
  );

  assign aw_load    = live_r && aw_any && !order_full && (!m_aw_valid_r || i_m_aw_ready);
  assign o_aw_ready = aw_load ? aw_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_aw_valid_r <= 1'b0;
    end else if (aw_load) begin
      m_aw_valid_r <= 1'b1;
    end else if (i_m_aw_ready) begin
      m_aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      m_aw_r <= i_aw[aw_idx];
    end
  end

  assign o_m_aw_valid = m_aw_valid_r;
  assign o_m_aw       = m_aw_r;

  rl_fifo #(
      .WIDTH(1),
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

  // Write data
  assign w_load    = !order_empty && i_w_valid[w_idx] && (!m_w_valid_r || i_m_w_ready);
  assign w_done    = w_load && i_w[w_idx].last;
  assign o_w_ready = w_load ? (N_SOURCE'(1) << w_idx) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_w_valid_r <= 1'b0;
    end else if (w_load) begin
      m_w_valid_r <= 1'b1;
    end else if (i_m_w_ready) begin
      m_w_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      m_w_r <= i_w[w_idx];
    end
  end

  assign o_m_w_valid = m_w_valid_r;
  assign o_m_w       = m_w_r;

  // Read data back to its bank
  assign r_dst       = r_r.id[BANK_ID_BIT];
  assign r_drain     = r_valid_r && i_r_ready[r_dst];
  assign o_m_r_ready = live_r && (!r_valid_r || i_r_ready[r_dst]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else if (i_m_r_valid && o_m_r_ready) begin
      r_valid_r <= 1'b1;
    end else if (r_drain) begin
      r_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_m_r_valid && o_m_r_ready) begin
      r_r <= i_m_r;
    end
  end

  assign o_r_valid   = r_valid_r ? (N_SOURCE'(1) << r_dst) : '0;
  assign o_r         = r_r;

  // Write response back to its bank
  assign b_dst       = b_b_r.id[BANK_ID_BIT];
  assign b_drain     = b_valid_r && i_b_ready[b_dst];
  assign o_m_b_ready = live_r && (!b_valid_r || i_b_ready[b_dst]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else if (i_m_b_valid && o_m_b_ready) begin
      b_valid_r <= 1'b1;
    end else if (b_drain) begin
      b_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_m_b_valid && o_m_b_ready) begin
      b_b_r <= i_m_b;
    end
  end

  assign o_b_valid = b_valid_r ? (N_SOURCE'(1) << b_dst) : '0;
  assign o_b       = b_b_r;

  // DRAM port channels
  rl_axi_check #(
      .WIDTH($bits(axi_ax_t))
  ) u_m_ar_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_m_ar_valid),
      .i_ready  (i_m_ar_ready),
      .i_payload(o_m_ar)
  );

  rl_axi_check #(
      .WIDTH($bits(axi_ax_t))
  ) u_m_aw_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_m_aw_valid),
      .i_ready  (i_m_aw_ready),
      .i_payload(o_m_aw)
  );

  rl_axi_check #(
      .WIDTH($bits(axi_w_t))
  ) u_m_w_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_m_w_valid),
      .i_ready  (i_m_w_ready),
      .i_payload(o_m_w)
  );

`ifndef SYNTHESIS
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_r_valid & ~i_r_ready) != '0 |=> $stable(
      o_r_valid
  ) && $stable(
      o_r
  ))
  else $error("rl_mem_mux: R changed before its bank took it");

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_b_valid & ~i_b_ready) != '0 |=> $stable(
      o_b_valid
  ) && $stable(
      o_b
  ))
  else $error("rl_mem_mux: B changed before its bank took it");

  a_w_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_w_ready != '0) |-> !order_empty)
  else $error("rl_mem_mux: W taken with no write address waiting for it");

  a_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (o_ar_ready == '0) && (o_aw_ready == '0)
                                                && !o_m_r_ready && !o_m_b_ready)
  else $error("rl_mem_mux: ready raised during reset");
`endif

endmodule
