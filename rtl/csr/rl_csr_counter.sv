// Event counter kept as two halves so that no carry chain spans the full width
module rl_csr_counter #(
    parameter int unsigned HALF_W = 32
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_clear,
    input  logic                i_inc,
    output logic [2*HALF_W-1:0] o_value
);

  localparam logic [HALF_W-1:0] LOW_FULL = '1;
  localparam logic [HALF_W-1:0] LOW_LAST = LOW_FULL - 1'b1;

  logic [HALF_W-1:0] low_r;
  logic [HALF_W-1:0] low_nxt;
  logic [HALF_W-1:0] high_r;
  logic [HALF_W-1:0] high_nxt;
  logic              low_full_r;
  logic              low_full_nxt;

  // The carry into the high half comes from a flag registered beside the low
  // half. Both halves then step on the same edge, so a snapshot of the two is
  // always consistent.
  always_comb begin
    low_nxt      = low_r;
    high_nxt     = high_r;
    low_full_nxt = low_full_r;
    if (i_clear) begin
      low_nxt      = '0;
      high_nxt     = '0;
      low_full_nxt = 1'b0;
    end else if (i_inc) begin
      low_nxt      = low_r + 1'b1;
      low_full_nxt = (low_r == LOW_LAST);
      if (low_full_r) begin
        high_nxt = high_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r      <= '0;
      high_r     <= '0;
      low_full_r <= 1'b0;
    end else begin
      low_r      <= low_nxt;
      high_r     <= high_nxt;
      low_full_r <= low_full_nxt;
    end
  end

  assign o_value = {high_r, low_r};

`ifndef SYNTHESIS
  a_low_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) low_full_r == (low_r == LOW_FULL))
  else $error("rl_csr_counter: carry flag does not match the low half");

  a_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> o_value == $past(
      o_value
  ) + (2 * HALF_W)'($past(
      i_inc
  )))
  else $error("rl_csr_counter: counter moved by other than its increment");

  a_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> o_value == '0)
  else $error("rl_csr_counter: clear did not zero the counter");
`endif

endmodule
