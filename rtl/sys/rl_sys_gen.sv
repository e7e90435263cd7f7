// Window generation counter and its reuse bookkeeping. A system-scope acquire
// of any tile asks for an advance; we move G to G+1 once that value is free,
// and answer every request that was pending at the move after the new G has
// reached every bank's P2. A retired value becomes free after a sweep of all
// banks that started once no bank held the value any more.
module rl_sys_gen
  import rl_pkg::*;
#(
    // Cycles from a move of G until the banks decide with the new value
    parameter int unsigned GEN_LATENCY = 4,
    // Cycles from a move of G until allocations under the old value show up
    // in the banks' held bits
    parameter int unsigned GEN_SETTLE  = 8
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic [    N_CU-1:0]            i_acq_req,
    output logic [    N_CU-1:0]            o_acq_done,
    output logic [L2_GEN_W-1:0]            o_gen,
    output logic                           o_advance_wait,
    output logic                           o_sweep_start,
    input  logic [  N_BANK-1:0]            i_sweep_done,
    input  logic [  N_BANK-1:0][N_GEN-1:0] i_gen_held
);

  localparam int unsigned DELAY_W = $clog2(GEN_LATENCY + 1);
  localparam int unsigned SETTLE_W = $clog2(GEN_SETTLE + 1);

  // Bank inputs
  logic [N_GEN-1:0] held_any;
  logic [N_GEN-1:0] held_r;
  logic [N_BANK-1:0] sweep_done_r;

  // Advance
  logic [L2_GEN_W-1:0] gen_r;
  logic [L2_GEN_W-1:0] gen_next;
  logic [N_CU-1:0] pending;
  logic next_free;
  logic move;
  logic [N_CU-1:0] batch_r;
  logic [DELAY_W-1:0] delay_r;
  logic answer;
  logic [N_CU-1:0] done_r;
  logic wait_r;

  // Reuse
  logic [SETTLE_W-1:0] settle_r;
  logic settled;
  logic [N_GEN-1:0] retired_r;
  logic [N_GEN-1:0] retired_nxt;
  logic [N_GEN-1:0] clean_r;
  logic [N_GEN-1:0] clean_nxt;
  logic [N_GEN-1:0] covered_r;
  logic [N_GEN-1:0] covered_nxt;
  logic [N_GEN-1:0] gen_onehot;

  // Sweep
  logic sweep_run_r;
  logic [N_BANK-1:0] swept_r;
  logic sweep_begin;
  logic sweep_end;
  logic sweep_start_r;

  // Bank inputs, registered once
  always_comb begin
    held_any = '0;
    for (int unsigned bank = 0; bank < N_BANK; bank++) begin
      held_any |= i_gen_held[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= '0;
      sweep_done_r <= '0;
    end else begin
      held_r       <= held_any;
      sweep_done_r <= i_sweep_done;
    end
  end

  // Advance. A tile drops its request the cycle after its done, so the done
  // cycle itself must not count as a new request.
  assign gen_next   = gen_r + 1'b1;
  assign gen_onehot = N_GEN'(1) << gen_r;
  assign pending    = i_acq_req & ~batch_r & ~done_r;
  assign next_free  = !retired_r[gen_next];
  assign move       = (pending != '0) && (batch_r == '0) && next_free;
  assign answer     = (batch_r != '0) && (delay_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r   <= '0;
      batch_r <= '0;
      delay_r <= '0;
      done_r  <= '0;
      wait_r  <= 1'b0;
    end else begin
      done_r <= '0;
      wait_r <= (pending != '0) && !next_free;
      if (move) begin
        gen_r   <= gen_next;
        batch_r <= pending;
        delay_r <= DELAY_W'(GEN_LATENCY);
      end else if (answer) begin
        batch_r <= '0;
        done_r  <= batch_r;
      end else if (delay_r != '0) begin
        delay_r <= delay_r - 1'b1;
      end
    end
  end

  assign o_gen          = gen_r;
  assign o_acq_done     = done_r;
  assign o_advance_wait = wait_r;

  // Settle time after a move, before a low held bit is trusted
  assign settled        = (settle_r == SETTLE_W'(GEN_SETTLE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= SETTLE_W'(GEN_SETTLE);
    end else if (move) begin
      settle_r <= '0;
    end else if (!settled) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  // Sweeps: one runs while a retired value is clean and waits for it
  assign sweep_begin = !sweep_run_r && ((retired_r & clean_r) != '0);
  assign sweep_end   = sweep_run_r && ((swept_r | sweep_done_r) == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_run_r   <= 1'b0;
      swept_r       <= '0;
      sweep_start_r <= 1'b0;
    end else begin
      sweep_start_r <= sweep_begin;
      if (sweep_begin) begin
        sweep_run_r <= 1'b1;
        swept_r     <= '0;
      end else if (sweep_end) begin
        sweep_run_r <= 1'b0;
        swept_r     <= '0;
      end else if (sweep_run_r) begin
        swept_r <= swept_r | sweep_done_r;
      end
    end
  end

  assign o_sweep_start = sweep_start_r;

  // Value bookkeeping: retired, clean (no holder left), covered (by the
  // running sweep), and free again once that sweep ends
  always_comb begin
    retired_nxt = retired_r;
    clean_nxt   = clean_r | (retired_r & ~held_r & {N_GEN{settled}});
    covered_nxt = covered_r;
    if (sweep_begin) begin
      covered_nxt = retired_r & clean_r;
    end
    if (sweep_end) begin
      retired_nxt = retired_r & ~covered_r;
      clean_nxt   = clean_nxt & ~covered_r;
      covered_nxt = '0;
    end
    if (move) begin
      retired_nxt = retired_nxt | gen_onehot;
      clean_nxt   = clean_nxt & ~gen_onehot;
      covered_nxt = covered_nxt & ~gen_onehot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retired_r <= '0;
      clean_r   <= '0;
      covered_r <= '0;
    end else begin
      retired_r <= retired_nxt;
      clean_r   <= clean_nxt;
      covered_r <= covered_nxt;
    end
  end

`ifndef SYNTHESIS
  // Low in the first cycle after reset, when $past still returns the cycle
  // before the reset edge. Checks that look back a cycle take it into their
  // antecedent, because a disable condition is not sampled.
  logic past_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      past_valid_r <= 1'b0;
    end else begin
      past_valid_r <= 1'b1;
    end
  end

  a_move_to_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move |-> !retired_r[gen_next])
  else $error("rl_sys_gen: generation moved to a value that is not free");

  a_current_not_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !retired_r[gen_r])
  else $error("rl_sys_gen: current generation marked retired");

  a_clean_retired :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (clean_r & ~retired_r) == '0)
  else $error("rl_sys_gen: clean value that is not retired");

  a_covered_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (covered_r & ~clean_r) == '0)
  else $error("rl_sys_gen: sweep covers a value that was not clean");

  a_covered_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (covered_r != '0) |-> sweep_run_r)
  else $error("rl_sys_gen: covered value with no sweep running");

  a_done_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_acq_done & ~i_acq_req) == '0)
  else $error("rl_sys_gen: advance done without a request");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r |-> (($past(i_acq_req & ~o_acq_done) & ~i_acq_req) == '0))
  else $error("rl_sys_gen: advance request dropped before its done");

  a_batch_requests :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (batch_r & ~i_acq_req) == '0)
  else $error("rl_sys_gen: request of an advance in flight dropped");

  a_sweep_done_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (sweep_done_r != '0) |-> sweep_run_r && !sweep_begin)
  else $error("rl_sys_gen: sweep done with no sweep running");

  a_sweep_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (sweep_done_r & swept_r) == '0)
  else $error("rl_sys_gen: bank finished one sweep twice");

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r |-> ((done_r & $past(done_r)) == '0))
  else $error("rl_sys_gen: two dones for one request");

  a_gen_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && (gen_r != $past(gen_r)) |-> (gen_r == $past(gen_next)))
  else $error("rl_sys_gen: generation moved by more than one");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_begin |-> !sweep_run_r)
  else $error("rl_sys_gen: sweep started while one runs");
`endif

endmodule
