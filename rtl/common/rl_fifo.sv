// Flop-based FIFO with registered full, empty and free count. Pushing into a
// full FIFO or popping an empty one is a protocol error caught by assertions.
module rl_fifo #(
  parameter int unsigned WIDTH = 8,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,
  input  logic             i_pop,
  output logic [WIDTH-1:0] o_data,
  output logic             o_empty,
  output logic             o_full,
  output logic [CNT_W-1:0] o_count
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_comb begin
    rd_ptr_nxt = i_pop ? ptr_inc(rd_ptr_r) : rd_ptr_r;
    wr_ptr_nxt = i_push ? ptr_inc(wr_ptr_r) : wr_ptr_r;
    count_nxt  = count_r + CNT_W'(i_push) - CNT_W'(i_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      rd_ptr_r <= rd_ptr_nxt;
      wr_ptr_r <= wr_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // Storage, not reset
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_data  = mem_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (count_r == CNT_W'(DEPTH));
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!o_full || i_pop))
  else $error("rl_fifo: push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("rl_fifo: pop from an empty FIFO");

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH))
  else $error("rl_fifo: count out of range");

  a_ptr_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((32'(wr_ptr_r) + DEPTH - 32'(rd_ptr_r)) % DEPTH) == (32'(count_r) % DEPTH))
  else $error("rl_fifo: pointers disagree with the count");

  // Order against a reference queue: the head is the oldest entry pushed
  // and not popped, so nothing is lost, duplicated or reordered
  logic [WIDTH-1:0] ref_q[$];
  logic             ref_head_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_q.delete();
    end else begin
      if (i_pop && (ref_q.size() != 0)) begin
        void'(ref_q.pop_front());
      end
      if (i_push) begin
        ref_q.push_back(i_data);
      end
    end
  end

  always_comb begin
    ref_head_ok = (ref_q.size() != 0) && (o_data == ref_q[0]);
  end

  a_ref_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == ref_q.size())
  else $error("rl_fifo: count differs from the reference queue");

  a_ref_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_empty |-> ref_head_ok)
  else $error("rl_fifo: head is not the oldest entry");
`endif

endmodule
