// One tile port of the response network. Every bank has its own queue of
// beats toward this tile, filled without backpressure because the bank only
// sends against credits. An age-aware round robin moves one beat a cycle into
// the output register, and each beat that leaves a queue returns one credit
// to its bank.
module rl_xbar_rsp_port
  import rl_pkg::*;
#(
  parameter int unsigned DEPTH = XRSP_DEPTH,
  parameter int unsigned AGE_LIMIT = XBAR_AGE_LIMIT
) (
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic  [N_BANK-1:0] i_push,
  input  xrsp_t [N_BANK-1:0] i_push_beat,
  output logic               o_rsp_valid,
  output xrsp_t              o_rsp,
  input  logic               i_rsp_ready,
  output logic  [N_BANK-1:0] o_credit
);

  xrsp_t              queue_head    [N_BANK];
  logic  [N_BANK-1:0] queue_empty;
  // Only the overflow assertion reads the full flags.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [N_BANK-1:0] queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [N_BANK-1:0] queue_pop;

  logic  [N_BANK-1:0] arb_grant;
  logic  [BANK_W-1:0] arb_idx;
  logic               arb_valid;
  logic               load;

  logic               out_valid_r;
  logic               out_valid_nxt;
  xrsp_t              out_beat_r;
  logic  [N_BANK-1:0] credit_r;

  // Bank queues
  for (genvar bank = 0; bank < N_BANK; bank++) begin : g_queue
    // Credits bound the queue, so its count is left open.
    /* verilator lint_off PINCONNECTEMPTY */
    rl_fifo #(
      .WIDTH($bits(xrsp_t)),
      .DEPTH(DEPTH)
    ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push[bank]),
      .i_data (i_push_beat[bank]),
      .i_pop  (queue_pop[bank]),
      .o_data (queue_head[bank]),
      .o_empty(queue_empty[bank]),
      .o_full (queue_full[bank]),
      .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Arbitration
  rl_arb_rr_age #(
    .N        (N_BANK),
    .AGE_LIMIT(AGE_LIMIT)
  ) u_arb (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_req      (~queue_empty),
    .i_advance  (load),
    .o_grant    (arb_grant),
    .o_grant_idx(arb_idx),
    .o_valid    (arb_valid)
  );

  assign load          = arb_valid && (!out_valid_r || i_rsp_ready);
  assign queue_pop     = load ? arb_grant : '0;

  // Output register
  assign out_valid_nxt = load || (out_valid_r && !i_rsp_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_beat_r <= queue_head[arb_idx];
    end
  end

  assign o_rsp_valid = out_valid_r;
  assign o_rsp       = out_beat_r;

  // Credits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= queue_pop;
    end
  end

  assign o_credit = credit_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Banks send only against credits, so a full queue is never pushed.
  a_queue_no_overflow :
  assert property ((i_push & queue_full & ~queue_pop) == '0)
  else $error("rl_xbar_rsp_port: response queue overflow");

  a_pop_onehot :
  assert property ($onehot0(queue_pop))
  else $error("rl_xbar_rsp_port: more than one bank popped");

  a_credit_pop :
  assert property (##1 credit_r == $past(queue_pop))
  else $error("rl_xbar_rsp_port: credit does not match a pop");

  a_out_stable :
  assert property ((out_valid_r && !i_rsp_ready) |=> (out_valid_r && $stable(out_beat_r)))
  else $error("rl_xbar_rsp_port: response changed while the tile stalls");

  // Responses drain. While a queue holds beats, at most PASS beats of other
  // queues are loaded before it is popped, so a beat pushed behind k others
  // leaves within (PASS + 1) * (k + 1) + 1 cycles in which the tile does not
  // stall the port.
  localparam int unsigned PASS = AGE_LIMIT + N_BANK - 2;
  localparam int unsigned PASS_W = $clog2(PASS + 2);

  logic [PASS_W-1:0] pass_r[N_BANK];
  logic [N_BANK-1:0] pass_ok;

  always_ff @(posedge i_clk) begin
    for (int unsigned bank = 0; bank < N_BANK; bank++) begin
      if (!i_rst_n || queue_pop[bank] || queue_empty[bank]) begin
        pass_r[bank] <= '0;
      end else if (load && (pass_r[bank] != '1)) begin
        pass_r[bank] <= pass_r[bank] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < N_BANK; bank++) begin
      pass_ok[bank] = 32'(pass_r[bank]) <= PASS;
    end
  end

  a_queue_served :
  assert property (&pass_ok)
  else $error("rl_xbar_rsp_port: a response queue passed over too often");
`endif

endmodule
