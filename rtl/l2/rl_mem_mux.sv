// Several AXI sources onto one manager port: two L2 banks onto a DRAM port, or
// the four banks onto the host port. AR and AW are granted round robin, W
// follows the order in which AWs were taken, one whole burst at a time, and R
// and B go back to the source named by the top bits of the port's ID. Every
// channel has a one-entry register slice, so the port's valids and payloads
// come from flops.
module rl_mem_mux
  import rl_pkg::*;
#(
    parameter int unsigned N_SOURCE = 2,
    parameter int unsigned ID_W     = DRAM_ID_W
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic    [N_SOURCE-1:0] i_ar_valid,
    input  axi_ax_t [N_SOURCE-1:0] i_ar,
    output logic    [N_SOURCE-1:0] o_ar_ready,
    output logic    [N_SOURCE-1:0] o_r_valid,
    output axi_r_t                 o_r,
    input  logic    [N_SOURCE-1:0] i_r_ready,
    input  logic    [N_SOURCE-1:0] i_aw_valid,
    input  axi_ax_t [N_SOURCE-1:0] i_aw,
    output logic    [N_SOURCE-1:0] o_aw_ready,
    input  logic    [N_SOURCE-1:0] i_w_valid,
    input  axi_w_t  [N_SOURCE-1:0] i_w,
    output logic    [N_SOURCE-1:0] o_w_ready,
    output logic    [N_SOURCE-1:0] o_b_valid,
    output axi_b_t                 o_b,
    input  logic    [N_SOURCE-1:0] i_b_ready,
    output logic                   o_m_ar_valid,
    output axi_ax_t                o_m_ar,
    input  logic                   i_m_ar_ready,
    input  logic                   i_m_r_valid,
    input  axi_r_t                 i_m_r,
    output logic                   o_m_r_ready,
    output logic                   o_m_aw_valid,
    output axi_ax_t                o_m_aw,
    input  logic                   i_m_aw_ready,
    output logic                   o_m_w_valid,
    output axi_w_t                 o_m_w,
    input  logic                   i_m_w_ready,
    input  logic                   i_m_b_valid,
    input  axi_b_t                 i_m_b,
    output logic                   o_m_b_ready
);

  // The source index sits in the top bits of the port's ID
  localparam int unsigned SOURCE_W = $clog2(N_SOURCE);
  localparam int unsigned SOURCE_ID_LSB = ID_W - SOURCE_W;
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);

  logic                      live_r;

  logic    [   N_SOURCE-1:0] ar_grant;
  logic    [   SOURCE_W-1:0] ar_idx;
  logic                      ar_any;
  logic                      ar_load;
  logic                      m_ar_valid_r;
  axi_ax_t                   m_ar_r;

  logic    [   N_SOURCE-1:0] aw_grant;
  logic    [   SOURCE_W-1:0] aw_idx;
  logic                      aw_any;
  logic                      aw_load;
  logic                      m_aw_valid_r;
  axi_ax_t                   m_aw_r;

  logic                      order_empty;
  logic                      order_full;
  logic    [   SOURCE_W-1:0] w_idx;
  logic                      w_load;
  logic                      w_done;
  logic                      m_w_valid_r;
  axi_w_t                    m_w_r;

  logic                      r_valid_r;
  axi_r_t                    r_r;
  logic    [   SOURCE_W-1:0] r_dst;
  logic                      r_drain;
  logic                      b_valid_r;
  axi_b_t                    b_b_r;
  logic    [   SOURCE_W-1:0] b_dst;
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

  // Write address, remembering which source owes the data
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
      .WIDTH(SOURCE_W),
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

  // Read data back to its source
  assign r_dst       = r_r.id[SOURCE_ID_LSB+:SOURCE_W];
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

  // Write response back to its source
  assign b_dst       = b_b_r.id[SOURCE_ID_LSB+:SOURCE_W];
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

  // Manager port channels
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

  // Source channels
  for (genvar source = 0; source < N_SOURCE; source++) begin : g_source_check
    rl_axi_check #(
        .WIDTH($bits(axi_ax_t))
    ) u_ar_check (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (i_ar_valid[source]),
        .i_ready  (o_ar_ready[source]),
        .i_payload(i_ar[source])
    );

    rl_axi_check #(
        .WIDTH($bits(axi_ax_t))
    ) u_aw_check (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (i_aw_valid[source]),
        .i_ready  (o_aw_ready[source]),
        .i_payload(i_aw[source])
    );

    rl_axi_check #(
        .WIDTH($bits(axi_w_t))
    ) u_w_check (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (i_w_valid[source]),
        .i_ready  (o_w_ready[source]),
        .i_payload(i_w[source])
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (N_SOURCE >= 2 && (N_SOURCE & (N_SOURCE - 1)) == 0)
    else $error("rl_mem_mux: the source count must be a power of two, two or more");
    assert (ID_W > SOURCE_W && ID_W <= HOST_ID_W)
    else $error("rl_mem_mux: the port ID must hold the source index and fit the ID field");
  end

  // Source of each AR and AW by its ID, and the source of the W burst under way
  logic [N_SOURCE-1:0] ar_foreign;
  logic [N_SOURCE-1:0] aw_foreign;
  logic                in_burst_r;
  logic [SOURCE_W-1:0] burst_source_r;

  // The ID bits from the source index up must be the index, so an ID also
  // fits a port narrower than the ID field
  always_comb begin
    for (int unsigned source = 0; source < N_SOURCE; source++) begin
      ar_foreign[source] = i_ar_valid[source]
          && (i_ar[source].id[HOST_ID_W-1:SOURCE_ID_LSB] != (HOST_ID_W - SOURCE_ID_LSB)'(source));
      aw_foreign[source] = i_aw_valid[source]
          && (i_aw[source].id[HOST_ID_W-1:SOURCE_ID_LSB] != (HOST_ID_W - SOURCE_ID_LSB)'(source));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_burst_r     <= 1'b0;
      burst_source_r <= '0;
    end else if (w_load) begin
      in_burst_r     <= !i_w[w_idx].last;
      burst_source_r <= w_idx;
    end
  end

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_r_valid & ~i_r_ready) != '0 |=> $stable(
      o_r_valid
  ) && $stable(
      o_r
  ))
  else $error("rl_mem_mux: R changed before its source took it");

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_b_valid & ~i_b_ready) != '0 |=> $stable(
      o_b_valid
  ) && $stable(
      o_b
  ))
  else $error("rl_mem_mux: B changed before its source took it");

  a_source_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ar_foreign == '0) && (aw_foreign == '0))
  else $error("rl_mem_mux: a source's AR or AW ID does not name the source");

  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_ar_ready
  ) && $onehot0(
      o_aw_ready
  ) && $onehot0(
      o_w_ready
  ))
  else $error("rl_mem_mux: two sources granted on one channel");

  a_w_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_w_ready != '0) |-> !order_empty)
  else $error("rl_mem_mux: W taken with no write address waiting for it");

  a_w_not_interleaved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_load && in_burst_r |-> (w_idx == burst_source_r))
  else $error("rl_mem_mux: W beats of two bursts interleaved");

  a_ready_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (o_ar_ready == '0) && (o_aw_ready == '0)
                                                && (o_w_ready == '0)
                                                && !o_m_r_ready && !o_m_b_ready)
  else $error("rl_mem_mux: ready raised during reset");

  a_valid_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_m_ar_valid && !o_m_aw_valid
                                                && !o_m_w_valid && (o_r_valid == '0)
                                                && (o_b_valid == '0))
  else $error("rl_mem_mux: valid raised during reset");
`endif

endmodule
