// Timed FIFO that holds each beat of one AXI channel for i_latency cycles
// while younger beats queue behind it, so a memory model behind it is pipelined.
module rl_axi_delay #(
    parameter int PAYLOAD_W = 64,
    parameter int DEPTH = 128,
    parameter int LATENCY_W = 8
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic [LATENCY_W-1:0] i_latency,
    input logic                 i_hold,

    input  logic                 i_valid,
    output logic                 o_ready,
    input  logic [PAYLOAD_W-1:0] i_payload,

    output logic                 o_valid,
    input  logic                 i_ready,
    output logic [PAYLOAD_W-1:0] o_payload
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int CYCLE_W = 32;

  typedef logic [PTR_W:0] ptr_t;
  typedef logic [CYCLE_W-1:0] cycle_t;

  cycle_t                 cycle_r;
  cycle_t                 cycle_nxt;
  ptr_t                   head_r;
  ptr_t                   head_nxt;
  ptr_t                   tail_r;
  ptr_t                   tail_nxt;
  ptr_t                   count;
  logic                   push;
  logic                   pop;
  logic                   head_due;
  cycle_t                 head_wait;
  logic   [PAYLOAD_W-1:0] payload_r [DEPTH];
  cycle_t                 release_r [DEPTH];

  // Occupancy
  assign count     = tail_r - head_r;
  assign o_ready   = (count != ptr_t'(DEPTH)) && !i_hold;
  assign push      = i_valid && o_ready;
  assign pop       = o_valid && i_ready;

  // Head release
  assign head_wait = cycle_r - release_r[head_r[PTR_W-1:0]];
  assign head_due  = !head_wait[CYCLE_W-1];
  assign o_valid   = (count != '0) && head_due;
  assign o_payload = payload_r[head_r[PTR_W-1:0]];

  // Pointers
  always_comb begin
    cycle_nxt = cycle_r + 1'b1;
    head_nxt  = head_r + ptr_t'(pop);
    tail_nxt  = tail_r + ptr_t'(push);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
    end else begin
      cycle_r <= cycle_nxt;
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
    end
  end

  // Storage. The release cycle is fixed at acceptance, so a change of
  // i_latency never withdraws a beat that is already presented.
  always_ff @(posedge i_clk) begin
    if (push) begin
      payload_r[tail_r[PTR_W-1:0]] <= i_payload;
      release_r[tail_r[PTR_W-1:0]] <= cycle_r + cycle_t'(i_latency);
    end
  end

  // Assertions
  logic input_stalled;
  logic output_stalled;

  assign input_stalled  = i_valid && !o_ready;
  assign output_stalled = o_valid && !i_ready;

  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) input_stalled |=> i_valid)
  else $error("rl_axi_delay: input beat dropped before it was accepted");

  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) input_stalled |=> $stable(i_payload))
  else $error("rl_axi_delay: input beat changed before it was accepted");

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) output_stalled |=> o_valid)
  else $error("rl_axi_delay: output beat dropped before it was accepted");

  a_output_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) output_stalled |=> $stable(o_payload))
  else $error("rl_axi_delay: output beat changed before it was accepted");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= ptr_t'(DEPTH))
  else $error("rl_axi_delay: occupancy %0d beyond depth", count);

endmodule
