// One bank input of the request network. Every source has its own queue of
// beats for this bank, and an age-aware round robin picks the next request
// among the sources whose response room at the bank is up. A store of two
// beats locks the bank input to its source until its last beat, even across
// a gap between the beats. The picked beat waits in an output register.
module rl_xbar_req_bank
  import rl_pkg::*;
(
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic  [N_CU-1:0] i_push,
  input  xreq_t [N_CU-1:0] i_push_beat,
  output logic  [N_CU-1:0] o_ready,
  input  logic  [N_CU-1:0] i_room,
  output logic             o_req_valid,
  output xreq_t            o_req,
  input  logic             i_req_ready,
  output logic  [N_CU-1:0] o_grant
);

  xreq_t            queue_in      [N_CU];
  xreq_t            queue_head    [N_CU];
  logic  [N_CU-1:0] queue_empty;
  logic  [N_CU-1:0] queue_full;
  logic  [N_CU-1:0] queue_pop;
  logic             run_r;

  logic  [N_CU-1:0] lock_mask;
  logic  [N_CU-1:0] eligible;
  logic  [N_CU-1:0] arb_grant;
  logic  [CU_W-1:0] arb_idx;
  logic             arb_valid;
  logic             arb_advance;

  logic             locked_r;
  logic             locked_nxt;
  logic  [CU_W-1:0] lock_src_r;
  logic  [CU_W-1:0] lock_src_nxt;
  logic  [CU_W-1:0] pick_src;
  logic             pick_valid;
  logic             load;

  logic             out_valid_r;
  logic             out_valid_nxt;
  xreq_t            out_beat_r;
  logic             take;
  logic  [N_CU-1:0] grant_r;
  logic  [N_CU-1:0] grant_nxt;

  // Source queues
  for (genvar src = 0; src < N_CU; src++) begin : g_queue
    always_comb begin
      queue_in[src]     = i_push_beat[src];
      queue_in[src].src = CU_W'(src);
    end

    // The ready comes from full, so the count is left open.
    /* verilator lint_off PINCONNECTEMPTY */
    rl_fifo #(
      .WIDTH($bits(xreq_t)),
      .DEPTH(XREQ_DEPTH)
    ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push[src]),
      .i_data (queue_in[src]),
      .i_pop  (queue_pop[src]),
      .o_data (queue_head[src]),
      .o_empty(queue_empty[src]),
      .o_full (queue_full[src]),
      .o_count()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Ready stays low for one cycle after reset so that it comes from a flop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  assign o_ready   = {N_CU{run_r}} & ~queue_full;

  // Arbitration
  assign lock_mask = locked_r ? (N_CU'(1) << lock_src_r) : '0;
  assign eligible  = ~queue_empty & i_room & ~lock_mask;

  rl_arb_rr_age #(
    .N        (N_CU),
    .AGE_LIMIT(XBAR_AGE_LIMIT)
  ) u_arb (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_req      (eligible),
    .i_advance  (arb_advance),
    .o_grant    (arb_grant),
    .o_grant_idx(arb_idx),
    .o_valid    (arb_valid)
  );

  // The second beat of a store skips the room check because its request
  // was admitted with the first beat.
  always_comb begin
    if (locked_r) begin
      pick_src   = lock_src_r;
      pick_valid = !queue_empty[lock_src_r];
    end else begin
      pick_src   = arb_idx;
      pick_valid = arb_valid;
    end
    load        = pick_valid && (!out_valid_r || i_req_ready);
    arb_advance = load && !locked_r;
    queue_pop   = '0;
    if (load) begin
      queue_pop = locked_r ? lock_mask : arb_grant;
    end
  end

  // Request lock
  always_comb begin
    locked_nxt   = locked_r;
    lock_src_nxt = lock_src_r;
    if (load) begin
      locked_nxt   = !queue_head[pick_src].last;
      lock_src_nxt = pick_src;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      locked_r   <= 1'b0;
      lock_src_r <= '0;
    end else begin
      locked_r   <= locked_nxt;
      lock_src_r <= lock_src_nxt;
    end
  end

  // Output register
  assign out_valid_nxt = load || (out_valid_r && !i_req_ready);
  assign take          = out_valid_r && i_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_beat_r <= queue_head[pick_src];
    end
  end

  assign o_req_valid = out_valid_r;
  assign o_req       = out_beat_r;

  // Grant pulses
  always_comb begin
    grant_nxt = '0;
    if (take && out_beat_r.last) begin
      grant_nxt[out_beat_r.src] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r <= '0;
    end else begin
      grant_r <= grant_nxt;
    end
  end

  assign o_grant = grant_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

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

  a_queue_no_overflow :
  assert property ((i_push & queue_full) == '0)
  else $error("rl_xbar_req_bank: push into a full source queue");

  a_pop_onehot :
  assert property ($onehot0(queue_pop))
  else $error("rl_xbar_req_bank: more than one source popped");

  a_pop_nonempty :
  assert property ((queue_pop & queue_empty) == '0)
  else $error("rl_xbar_req_bank: pop from an empty source queue");

  a_pick_room :
  assert property ((load && !locked_r) |-> i_room[pick_src])
  else $error("rl_xbar_req_bank: source picked without response room");

  a_lock_taken :
  assert property ((load && !queue_head[pick_src].last) |=> locked_r)
  else $error("rl_xbar_req_bank: lock not taken after a first beat");

  a_lock_source :
  assert property ((locked_r && load) |-> (pick_src == lock_src_r))
  else $error("rl_xbar_req_bank: other source picked while locked");

  a_lock_stable :
  assert property (locked_r |=> (!locked_r || $stable(lock_src_r)))
  else $error("rl_xbar_req_bank: lock moved to another source");

  a_out_stable :
  assert property ((out_valid_r && !i_req_ready) |=> (out_valid_r && $stable(out_beat_r)))
  else $error("rl_xbar_req_bank: request changed while waiting for the bank");

  a_grant_take :
  assert property (past_valid_r && (grant_r != '0) |-> $past(take && out_beat_r.last))
  else $error("rl_xbar_req_bank: grant without a taken last beat");

  a_grant_onehot :
  assert property ($onehot0(grant_r))
  else $error("rl_xbar_req_bank: grant not one-hot");

  // Order per source: the bank takes the beats of every source in the order
  // they were pushed, none lost or duplicated
  xreq_t ref_q      [N_CU][$];
  logic  ref_take_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned src = 0; src < N_CU; src++) begin
        ref_q[src].delete();
      end
    end else begin
      if (take && (ref_q[out_beat_r.src].size() != 0)) begin
        void'(ref_q[out_beat_r.src].pop_front());
      end
      for (int unsigned src = 0; src < N_CU; src++) begin
        if (i_push[src]) begin
          ref_q[src].push_back(queue_in[src]);
        end
      end
    end
  end

  always_comb begin
    ref_take_ok = (ref_q[out_beat_r.src].size() != 0) && (out_beat_r == ref_q[out_beat_r.src][0]);
  end

  a_source_order :
  assert property (take |-> ref_take_ok)
  else $error("rl_xbar_req_bank: beat taken out of its source's push order");
`endif

endmodule
