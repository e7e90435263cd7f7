// Formal harness of rl_fifo: the FIFO against a shifting reference queue
module rl_fv_fifo #(
    parameter  int unsigned WIDTH = 2,
    parameter  int unsigned DEPTH = 3,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop
);

  logic [WIDTH-1:0] data;
  logic             empty;
  logic             full;
  logic [CNT_W-1:0] count;

  rl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .i_pop  (i_pop),
      .o_data (data),
      .o_empty(empty),
      .o_full (full),
      .o_count(count)
  );

  // Reference queue, head in entry 0
  logic [WIDTH-1:0] ref_q[DEPTH];
  logic [CNT_W-1:0] ref_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_count <= '0;
    end else begin
      ref_count <= ref_count + CNT_W'(i_push) - CNT_W'(i_pop);
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (i_pop) begin
          if (i_push && (32'(ref_count) == slot + 1)) begin
            ref_q[slot] <= i_data;
          end else if (slot + 1 < DEPTH) begin
            ref_q[slot] <= ref_q[slot+1];
          end
        end else if (i_push && (32'(ref_count) == slot)) begin
          ref_q[slot] <= i_data;
        end
      end
    end
  end

  // Reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge i_clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!i_rst_n);
    end
  end

  // Input protocol
  always_comb begin
    if (i_rst_n) begin
      assume (!i_pop || !empty);
      assume (!i_push || !full || i_pop);
    end
  end

  // Properties
  always_comb begin
    if (started && i_rst_n) begin
      p_count : assert (count == ref_count);
      p_empty : assert (empty == (ref_count == '0));
      p_full : assert (full == (ref_count == CNT_W'(DEPTH)));
      p_head : assert (empty || (data == ref_q[0]));
    end
  end

  // Reachability: full, a push and pop while full, and a pointer wrap
  logic wrapped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wrapped_r <= 1'b0;
    end else if (full && i_pop) begin
      wrapped_r <= 1'b1;
    end
  end

  always_comb begin
    if (started && i_rst_n) begin
      c_full : cover (full);
      c_full_push_pop : cover (full && i_push && i_pop);
      c_refill : cover (wrapped_r && full);
    end
  end

endmodule
