// Formal harness of rl_arb_rr_age: grant rules and bounded wait
module rl_fv_arb #(
    parameter int unsigned N = 4,
    parameter int unsigned AGE_LIMIT = 3,
    // Longest run of cycles with a grant and no advance
    parameter int unsigned STALL = 1,
    // Cycles a held request may wait before its advance
    parameter int unsigned WAIT_BOUND = 16,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2),
    localparam int unsigned STALL_W = $clog2(STALL + 2)
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_advance
);

  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             valid;

  rl_arb_rr_age #(
      .N        (N),
      .AGE_LIMIT(AGE_LIMIT)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_advance  (i_advance),
      .o_grant    (grant),
      .o_grant_idx(grant_idx),
      .o_valid    (valid)
  );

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

  // Requests are held until their advance, and an advance comes at most
  // STALL cycles after a grant is offered
  logic [      N-1:0] req_r;
  logic [      N-1:0] taken_r;
  logic [STALL_W-1:0] stall_r;
  logic [ WAIT_W-1:0] wait_r  [N];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r   <= '0;
      taken_r <= '0;
      stall_r <= '0;
      for (int unsigned idx = 0; idx < N; idx++) begin
        wait_r[idx] <= '0;
      end
    end else begin
      req_r   <= i_req;
      taken_r <= i_advance ? grant : '0;
      stall_r <= (valid && !i_advance) ? stall_r + 1'b1 : '0;
      for (int unsigned idx = 0; idx < N; idx++) begin
        if (!i_req[idx] || (i_advance && grant[idx])) begin
          wait_r[idx] <= '0;
        end else if (wait_r[idx] <= WAIT_W'(WAIT_BOUND)) begin
          wait_r[idx] <= wait_r[idx] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (started && i_rst_n) begin
      assume (!i_advance || valid);
      assume ((req_r & ~taken_r & ~i_req) == '0);
      assume (stall_r < STALL_W'(STALL));
    end
  end

  // Properties
  always_comb begin
    if (started && i_rst_n) begin
      p_onehot : assert ((grant & (grant - 1'b1)) == '0);
      p_requested : assert ((grant & ~i_req) == '0);
      p_valid : assert (valid == (i_req != '0));
      p_granted : assert (!valid || (grant != '0));
      p_index : assert (!valid || (grant[grant_idx]));
      for (int unsigned idx = 0; idx < N; idx++) begin
        assert (wait_r[idx] < WAIT_W'(WAIT_BOUND));
      end
    end
  end

  // Reachability: the longest wait, and an aged requester served
  always_comb begin
    if (started && i_rst_n) begin
      c_longest_wait : cover (wait_r[0] == WAIT_W'(WAIT_BOUND - 1));
      c_aged_grant : cover (i_advance && (u_arb.aged != '0) && ((grant & u_arb.aged) != '0));
    end
  end

endmodule
