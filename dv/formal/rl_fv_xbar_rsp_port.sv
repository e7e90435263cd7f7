// Formal harness of rl_xbar_rsp_port: every beat a bank sends against a
// credit leaves on the tile port within WAIT_BOUND cycles in which the tile
// does not stall the port. The tile's ready is free. Each beat carries its
// bank and a running number of that bank in its low data bits, so the beat
// that leaves can be told apart from the others. The proof goes through a
// fairness lemma: a queue that holds beats is passed over by at most PASS
// loads of other queues before it is popped.
module rl_fv_xbar_rsp_port
  import rl_pkg::*;
#(
    // The proof runs with queues of three and an age limit of three. At the
    // built age limit of 16 PDR gave no result within seven minutes.
    parameter  int unsigned DEPTH = XRSP_DEPTH,
    parameter  int unsigned AGE_LIMIT = XBAR_AGE_LIMIT,
    // Loads of other queues while a queue with beats waits for its pop
    parameter  int unsigned PASS = AGE_LIMIT + N_BANK - 2,
    // Cycles without a stall from a bank's push to the cycle its beat leaves
    parameter  int unsigned WAIT_BOUND = (PASS + 1) * DEPTH + 1,
    localparam int unsigned CNT_W = XRSP_CNT_W,
    localparam int unsigned SEQ_W = 4,
    localparam int unsigned MARK_W = SEQ_W + BANK_W,
    localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic  [N_BANK-1:0] i_push,
    input xrsp_t [N_BANK-1:0] i_push_beat,
    input logic               i_rsp_ready,
    // Push whose beat is followed, chosen by the solver
    input logic               i_watch,
    input logic  [BANK_W-1:0] i_watch_bank
);

  logic               rsp_valid;
  xrsp_t              rsp;
  logic  [N_BANK-1:0] credit;

  rl_xbar_rsp_port #(
      .DEPTH    (DEPTH),
      .AGE_LIMIT(AGE_LIMIT)
  ) u_port (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_push),
      .i_push_beat(i_push_beat),
      .o_rsp_valid(rsp_valid),
      .o_rsp      (rsp),
      .i_rsp_ready(i_rsp_ready),
      .o_credit   (credit)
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

  logic check;
  assign check = started && i_rst_n;

  // Bank credits, as the bank pipeline keeps them
  logic [ CNT_W-1:0] credits_r[N_BANK];
  logic [ CNT_W-1:0] held_r   [N_BANK];
  logic [N_BANK-1:0] pop;
  logic [SEQ_W-1:0]  seq_r[N_BANK];

  assign pop = u_port.queue_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned bank = 0; bank < N_BANK; bank++) begin
        credits_r[bank] <= CNT_W'(DEPTH);
        held_r[bank]    <= '0;
        seq_r[bank]     <= '0;
      end
    end else begin
      for (int unsigned bank = 0; bank < N_BANK; bank++) begin
        credits_r[bank] <= credits_r[bank] - CNT_W'(i_push[bank]) + CNT_W'(credit[bank]);
        held_r[bank]    <= held_r[bank] + CNT_W'(i_push[bank]) - CNT_W'(pop[bank]);
        seq_r[bank]     <= seq_r[bank] + SEQ_W'(i_push[bank]);
      end
    end
  end

  always_comb begin
    if (check) begin
      for (int unsigned bank = 0; bank < N_BANK; bank++) begin
        assume (!i_push[bank] || (credits_r[bank] != '0));
        assume (!i_push[bank] || (i_push_beat[bank].data[MARK_W-1:0] == {BANK_W'(bank), seq_r[bank]}));
      end
    end
  end

  // The followed beat: beats ahead of it in its queue, then the output
  // register, then gone
  typedef enum logic [1:0] {
    WATCH_IDLE,
    WATCH_QUEUE,
    WATCH_OUT,
    WATCH_GONE
  } watch_e;

  watch_e              watch_r;
  logic   [BANK_W-1:0] watch_bank_r;
  logic   [ CNT_W-1:0] ahead_r;
  logic   [WAIT_W-1:0] wait_r;
  logic   [MARK_W-1:0] watch_mark_r;
  logic   [WAIT_W-1:0] own_r;
  logic   [WAIT_W-1:0] other_r;
  logic   [ CNT_W-1:0] ahead_start_r;
  logic                moved;
  logic                watch_start;
  logic                watch_load;
  logic                watch_leave;

  assign watch_start = i_watch && (watch_r == WATCH_IDLE);
  assign watch_load  = (watch_r == WATCH_QUEUE) && pop[watch_bank_r] && (ahead_r == '0);
  assign watch_leave = (watch_r == WATCH_OUT) && rsp_valid && i_rsp_ready;
  assign moved       = !(rsp_valid && !i_rsp_ready);

  always_comb begin
    if (check) begin
      assume (!i_watch || i_push[i_watch_bank]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r      <= WATCH_IDLE;
      watch_bank_r <= '0;
      ahead_r      <= '0;
      wait_r       <= '0;
      own_r        <= '0;
      other_r      <= '0;
      ahead_start_r <= '0;
    end else begin
      if (watch_start) begin
        own_r        <= '0;
        other_r      <= '0;
        ahead_start_r <= held_r[i_watch_bank] - CNT_W'(pop[i_watch_bank]);
        watch_r      <= WATCH_QUEUE;
        watch_bank_r <= i_watch_bank;
        ahead_r      <= held_r[i_watch_bank] - CNT_W'(pop[i_watch_bank]);
        wait_r       <= WAIT_W'(1);
      end else if (watch_r == WATCH_QUEUE || watch_r == WATCH_OUT) begin
        if ((wait_r != '1) && moved) begin
          wait_r <= wait_r + 1'b1;
        end
        if (watch_r == WATCH_QUEUE) begin
          if (pop[watch_bank_r]) begin
            own_r <= own_r + 1'b1;
          end else if (pop != '0) begin
            other_r <= other_r + 1'b1;
          end
        end
        if (watch_load) begin
          watch_r <= WATCH_OUT;
        end else if (watch_leave) begin
          watch_r <= WATCH_GONE;
        end else if ((watch_r == WATCH_QUEUE) && pop[watch_bank_r]) begin
          ahead_r <= ahead_r - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_start) begin
      watch_mark_r <= i_push_beat[i_watch_bank].data[MARK_W-1:0];
    end
  end

  // Fairness: loads of other queues since a queue with beats was last popped
  logic [WAIT_W-1:0] pass_r[N_BANK];

  always_ff @(posedge i_clk) begin
    for (int unsigned bank = 0; bank < N_BANK; bank++) begin
      if (!i_rst_n || pop[bank] || (held_r[bank] == '0)) begin
        pass_r[bank] <= '0;
      end else if ((pop != '0) && (pass_r[bank] != '1)) begin
        pass_r[bank] <= pass_r[bank] + 1'b1;
      end
    end
  end

  always_comb begin
    if (check) begin
      for (int unsigned bank = 0; bank < N_BANK; bank++) begin
        assert (32'(pass_r[bank]) <= PASS);
      end
      // Every cycle without a stall loads a beat while the followed one waits
      if (watch_r == WATCH_QUEUE) begin
        h_load : assert (!moved || (pop != '0));
        h_wait : assert (wait_r == WAIT_W'(1) + own_r + other_r);
        h_ahead : assert (32'(own_r) + 32'(ahead_r) == 32'(ahead_start_r));
        h_start : assert (32'(ahead_start_r) < DEPTH);
        h_other : assert (32'(other_r) <= PASS * 32'(own_r) + 32'(pass_r[watch_bank_r]));
      end
      if (watch_r == WATCH_OUT) begin
        h_out : assert (rsp_valid && (32'(wait_r) <= WAIT_BOUND));
      end
    end
  end

  // Properties
  always_comb begin
    if (check) begin
      p_wait : assert (!((watch_r == WATCH_QUEUE) || (watch_r == WATCH_OUT)) || (32'(wait_r) <= WAIT_BOUND));
      p_ahead : assert ((watch_r != WATCH_QUEUE) || (ahead_r < held_r[watch_bank_r]));
      p_beat : assert (!watch_leave || (rsp.data[MARK_W-1:0] == watch_mark_r));
      for (int unsigned bank = 0; bank < N_BANK; bank++) begin
        assert (32'(held_r[bank]) <= DEPTH);
      end
    end
  end

  // Reachability: the followed beat pushed behind a full queue and leaving,
  // and a queue passed over twice
  always_comb begin
    if (check) begin
      c_behind_full : cover (watch_start && (held_r[i_watch_bank] == CNT_W'(DEPTH - 1)) && (pop == '0));
      c_leave_behind : cover (watch_leave && (32'(ahead_start_r) == DEPTH - 1) && (other_r != '0));
      c_passed : cover (pass_r[0] == WAIT_W'(2));
    end
  end

endmodule
