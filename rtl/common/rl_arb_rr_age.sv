// Round-robin arbiter that gives way to requesters that have waited too long.
// A requester that has been refused AGE_LIMIT cycles in a row is aged, and the
// aged requesters are served first, still in round-robin order among them.
// The grant is combinational; i_advance moves the pointer past the winner
// once the granted transfer really happens.
module rl_arb_rr_age #(
  parameter int unsigned N = 4,
  parameter int unsigned AGE_LIMIT = 16,
  localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1,
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [N-1:0]     i_req,
  input  logic             i_advance,
  output logic [N-1:0]     o_grant,
  output logic [IDX_W-1:0] o_grant_idx,
  output logic             o_valid
);

  logic [IDX_W-1:0] ptr_r;
  logic [AGE_W-1:0] age_r[N];
  logic [N-1:0]     aged;
  logic [N-1:0]     pool;

  // Priority from the pointer upwards
  function automatic logic [IDX_W-1:0] pick(input logic [N-1:0] req, input logic [IDX_W-1:0] start);
    logic [IDX_W-1:0] winner;
    logic             found;
    winner = start;
    found  = 1'b0;
    for (int unsigned offset = 0; offset < N; offset++) begin
      logic [IDX_W-1:0] idx;
      idx = IDX_W'((32'(start) + offset) % N);
      if (!found && req[idx]) begin
        winner = idx;
        found  = 1'b1;
      end
    end
    return winner;
  endfunction

  always_comb begin
    for (int unsigned idx = 0; idx < N; idx++) begin
      aged[idx] = i_req[idx] && (age_r[idx] == AGE_W'(AGE_LIMIT));
    end
    pool        = (|aged) ? aged : i_req;
    o_valid     = |i_req;
    o_grant_idx = pick(pool, ptr_r);
    o_grant     = o_valid ? (N'(1) << o_grant_idx) : '0;
  end

  // Pointer and waiting ages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r <= '0;
      for (int unsigned idx = 0; idx < N; idx++) begin
        age_r[idx] <= '0;
      end
    end else if (i_advance) begin
      ptr_r <= (o_grant_idx == IDX_W'(N - 1)) ? '0 : o_grant_idx + 1'b1;
      for (int unsigned idx = 0; idx < N; idx++) begin
        if (o_grant[idx] || !i_req[idx]) begin
          age_r[idx] <= '0;
        end else if (age_r[idx] != AGE_W'(AGE_LIMIT)) begin
          age_r[idx] <= age_r[idx] + 1'b1;
        end
      end
    end else begin
      for (int unsigned idx = 0; idx < N; idx++) begin
        if (!i_req[idx]) begin
          age_r[idx] <= '0;
        end else if (age_r[idx] != AGE_W'(AGE_LIMIT)) begin
          age_r[idx] <= age_r[idx] + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("rl_arb_rr_age: grant not one-hot");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("rl_arb_rr_age: grant without request");

  a_advance_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_valid)
  else $error("rl_arb_rr_age: advance without a grant");

  a_valid_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (i_req != '0))
  else $error("rl_arb_rr_age: valid does not follow the requests");

  a_aged_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (aged != '0) |-> ((o_grant & aged) != '0))
  else $error("rl_arb_rr_age: aged requester passed over");
`endif

endmodule
