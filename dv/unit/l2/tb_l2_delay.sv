// Pipelined latency stage for one AXI address channel of the bank testbench
module tb_l2_delay #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [      7:0] i_latency,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef logic [PTR_W:0] ptr_t;

  logic [     31:0] cycle_r;
  ptr_t             head_r;
  ptr_t             tail_r;
  ptr_t             count;
  logic [WIDTH-1:0] data_r   [DEPTH];
  logic [     31:0] release_r[DEPTH];

  // Each beat leaves no earlier than its latency after it was taken
  assign count   = tail_r - head_r;
  assign o_ready = count != ptr_t'(DEPTH);
  assign o_valid = (count != '0) && ($signed(cycle_r - release_r[head_r[PTR_W-1:0]]) >= 0);
  assign o_data  = data_r[head_r[PTR_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
      head_r  <= head_r + ptr_t'(o_valid && i_ready);
      tail_r  <= tail_r + ptr_t'(i_valid && o_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && o_ready) begin
      data_r[tail_r[PTR_W-1:0]]    <= i_data;
      release_r[tail_r[PTR_W-1:0]] <= cycle_r + 32'(i_latency);
    end
  end

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("tb_l2_delay: output changed before it was accepted");

endmodule
