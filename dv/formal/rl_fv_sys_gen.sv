// Formal harness of rl_sys_gen: value reuse, one done per request, progress
module rl_fv_sys_gen
  import rl_pkg::*;
#(
    parameter int unsigned GEN_LATENCY = 4,
    parameter int unsigned GEN_SETTLE = 8,
    // Latest cycle, counted from the last cycle a value was current, in which
    // a bank may raise its held bit for that value
    parameter int unsigned HELD_LAG = GEN_SETTLE,
    // Invariants on the unit's state that induction needs; off for BMC runs
    // that must fail on the properties themselves
    parameter bit HELPERS = 1'b1,
    // Progress only: the environment's bounds and the wait to prove
    parameter bit PROGRESS = 1'b0,
    parameter int unsigned HOLD_BOUND = 4,
    parameter int unsigned SWEEP_BOUND = 4,
    parameter int unsigned WAIT_BOUND = 64,
    localparam int unsigned AGE_MAX = ((HELD_LAG > HOLD_BOUND) ? HELD_LAG : HOLD_BOUND) + 1,
    localparam int unsigned AGE_W = $clog2(AGE_MAX + 1),
    localparam int unsigned LAT_W = $clog2(GEN_LATENCY + 2),
    localparam int unsigned SWEEP_W = $clog2(SWEEP_BOUND + 2),
    localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 2)
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic [    N_CU-1:0]            i_acq_req,
    input logic [  N_BANK-1:0]            i_sweep_done,
    input logic [  N_BANK-1:0][N_GEN-1:0] i_gen_held,
    // Value whose reuse is checked, any value but fixed for the run
    input logic [L2_GEN_W-1:0]            i_watch
);

  logic [    N_CU-1:0] acq_done;
  logic [L2_GEN_W-1:0] gen;
  logic                advance_wait;
  logic                sweep_start;

  rl_sys_gen #(
      .GEN_LATENCY(GEN_LATENCY),
      .GEN_SETTLE (GEN_SETTLE)
  ) u_gen (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_acq_req     (i_acq_req),
      .o_acq_done    (acq_done),
      .o_gen         (gen),
      .o_advance_wait(advance_wait),
      .o_sweep_start (sweep_start),
      .i_sweep_done  (i_sweep_done),
      .i_gen_held    (i_gen_held)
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

  // Held bits, any bank
  logic [N_GEN-1:0] held_any;

  always_comb begin
    held_any = '0;
    for (int unsigned bank = 0; bank < N_BANK; bank++) begin
      held_any |= i_gen_held[bank];
    end
  end

  // Watched value: cycles since it was last current, saturating
  logic [L2_GEN_W-1:0] watch_r;
  logic                watch_current;
  logic                watch_held;
  logic                watch_held_r;
  logic [   AGE_W-1:0] watch_age_r;
  logic [   AGE_W-1:0] watch_age;

  assign watch_current = (gen == i_watch);
  assign watch_held    = held_any[i_watch];
  assign watch_age     = watch_current ? '0 : watch_age_r;

  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
    if (!i_rst_n) begin
      watch_held_r <= 1'b0;
      watch_age_r  <= AGE_W'(AGE_MAX);
    end else begin
      watch_held_r <= watch_held;
      if (watch_age != AGE_W'(AGE_MAX)) begin
        watch_age_r <= watch_age + 1'b1;
      end
    end
  end

  // Banks: a sweep done only while that bank sweeps
  logic [N_BANK-1:0] bank_run_r;
  logic [SWEEP_W-1:0] bank_time_r[N_BANK];
  logic sweep_complete;

  assign sweep_complete = (bank_run_r != '0) && ((bank_run_r & ~i_sweep_done) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_run_r <= '0;
      for (int unsigned bank = 0; bank < N_BANK; bank++) begin
        bank_time_r[bank] <= '0;
      end
    end else begin
      for (int unsigned bank = 0; bank < N_BANK; bank++) begin
        if (sweep_start) begin
          bank_run_r[bank]  <= 1'b1;
          bank_time_r[bank] <= '0;
        end else if (i_sweep_done[bank]) begin
          bank_run_r[bank] <= 1'b0;
        end else if (bank_run_r[bank] && (bank_time_r[bank] != SWEEP_W'(SWEEP_BOUND + 1))) begin
          bank_time_r[bank] <= bank_time_r[bank] + 1'b1;
        end
      end
    end
  end

  // Tiles: a request is held until its done and dropped the cycle after
  logic [N_CU-1:0] req_r;
  logic [N_CU-1:0] done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r  <= '0;
      done_r <= '0;
    end else begin
      req_r  <= i_acq_req;
      done_r <= acq_done;
    end
  end

  // Environment
  always_comb begin
    if (started) begin
      assume (i_watch == watch_r);
    end
    if (check) begin
      assume ((i_sweep_done & ~bank_run_r) == '0);
      assume ((req_r & ~done_r & ~i_acq_req) == '0);
      assume ((done_r & i_acq_req) == '0);
      assume (!watch_held || watch_held_r || (watch_age <= AGE_W'(HELD_LAG)));
    end
  end

  // Reuse rule, kept apart from the design: the watched value becomes free
  // when a sweep that started after it was current, with its held bit low,
  // has ended in every bank, and its held bit stayed low meanwhile. After
  // reset every value but 0 is free.
  logic                watch_free_r;
  logic                watch_armed_r;
  logic [L2_GEN_W-1:0] gen_r;
  logic                moved;

  assign moved = (gen != gen_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_free_r  <= (i_watch != '0);
      watch_armed_r <= 1'b0;
      gen_r         <= '0;
    end else begin
      gen_r <= gen;
      if (watch_current) begin
        watch_free_r  <= 1'b0;
        watch_armed_r <= 1'b0;
      end else if (watch_held) begin
        watch_armed_r <= 1'b0;
      end else if (sweep_start) begin
        watch_armed_r <= !watch_free_r;
      end else if (sweep_complete) begin
        watch_free_r  <= watch_free_r || watch_armed_r;
        watch_armed_r <= 1'b0;
      end
    end
  end

  // Requests: one done each, after the move they joined has been visible
  // GEN_LATENCY + 1 cycles
  logic [N_CU-1:0] answered_r;
  logic [N_CU-1:0] active;
  logic [N_CU-1:0] active_r;
  logic [LAT_W-1:0] seen_r[N_CU];
  logic [WAIT_W-1:0] wait_r[N_CU];

  assign active = i_acq_req & ~answered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answered_r <= '0;
      active_r   <= '0;
      for (int unsigned tile = 0; tile < N_CU; tile++) begin
        seen_r[tile] <= '0;
        wait_r[tile] <= '0;
      end
    end else begin
      active_r <= active & ~acq_done;
      for (int unsigned tile = 0; tile < N_CU; tile++) begin
        answered_r[tile] <= i_acq_req[tile] && (answered_r[tile] || acq_done[tile]);
        if (!active[tile] || acq_done[tile]) begin
          seen_r[tile] <= '0;
        end else if (seen_r[tile] != '0) begin
          if (seen_r[tile] != LAT_W'(GEN_LATENCY + 1)) begin
            seen_r[tile] <= seen_r[tile] + 1'b1;
          end
        end else if (moved && active_r[tile]) begin
          seen_r[tile] <= LAT_W'(1);
        end
        if (!active[tile] || acq_done[tile]) begin
          wait_r[tile] <= '0;
        end else if (wait_r[tile] != WAIT_W'(WAIT_BOUND + 1)) begin
          wait_r[tile] <= wait_r[tile] + 1'b1;
        end
      end
    end
  end

  // Progress: every bank sweeps within SWEEP_BOUND cycles, and no held bit
  // stays up longer than HOLD_BOUND cycles after its value was current
  if (PROGRESS) begin : g_progress
    logic [AGE_W-1:0] age_r[N_GEN];
    logic [AGE_W-1:0] age  [N_GEN];

    always_comb begin
      for (int unsigned value = 0; value < N_GEN; value++) begin
        age[value] = (gen == L2_GEN_W'(value)) ? '0 : age_r[value];
      end
    end

    always_ff @(posedge i_clk) begin
      for (int unsigned value = 0; value < N_GEN; value++) begin
        if (!i_rst_n) begin
          age_r[value] <= AGE_W'(AGE_MAX);
        end else if (age[value] != AGE_W'(AGE_MAX)) begin
          age_r[value] <= age[value] + 1'b1;
        end
      end
    end

    always_comb begin
      if (check) begin
        for (int unsigned bank = 0; bank < N_BANK; bank++) begin
          assume (!bank_run_r[bank] || (bank_time_r[bank] < SWEEP_W'(SWEEP_BOUND)));
        end
        for (int unsigned value = 0; value < N_GEN; value++) begin
          assume (!held_any[value] || (age[value] <= AGE_W'(HOLD_BOUND)));
        end
        for (int unsigned tile = 0; tile < N_CU; tile++) begin
          assert (wait_r[tile] <= WAIT_W'(WAIT_BOUND));
        end
      end
    end
  end

  // Invariants on the unit's own state that make the properties inductive
  if (HELPERS) begin : g_helpers
    logic watch_retired;
    logic watch_clean;
    logic watch_covered;

    assign watch_retired = u_gen.retired_r[i_watch];
    assign watch_clean   = u_gen.clean_r[i_watch];
    assign watch_covered = u_gen.covered_r[i_watch];

    always_comb begin
      if (check) begin
        h_free : assert (watch_current || watch_free_r || watch_retired);
        h_clean_retired : assert (!watch_clean || watch_retired);
        h_covered_clean : assert (!watch_covered || watch_clean);
        h_covered_run : assert (!watch_covered || u_gen.sweep_run_r);
        h_ranges :
        assert ((u_gen.settle_r <= GEN_SETTLE) && (u_gen.delay_r <= GEN_LATENCY)
                          && (watch_age_r <= AGE_W'(AGE_MAX)));
        h_current : assert (!watch_current || !watch_retired);
        h_covered_armed : assert (!watch_covered || sweep_start || watch_armed_r || watch_free_r);
        h_clean_held : assert (!watch_clean || (!watch_held_r && (watch_age > AGE_W'(HELD_LAG))));
        h_settle_age :
        assert (watch_current || (watch_age > AGE_W'(u_gen.settle_r))
                               || (watch_age == AGE_W'(AGE_MAX)));
        h_idle :
        assert (u_gen.sweep_run_r || ((bank_run_r == '0) && (u_gen.sweep_done_r == '0)
                                              && (u_gen.swept_r == '0) && !sweep_start));
        h_running :
        assert (!u_gen.sweep_run_r || sweep_start
                            || (bank_run_r == ~(u_gen.swept_r | u_gen.sweep_done_r)));
        h_start :
        assert (!sweep_start || (u_gen.sweep_run_r && (u_gen.swept_r == '0)
                                           && (u_gen.sweep_done_r == '0)));
        h_held : assert (u_gen.held_r[i_watch] == watch_held_r);
        h_gen : assert (gen_r == gen || moved);
        h_move_batch : assert (!moved || ((u_gen.batch_r != '0) && (u_gen.delay_r == GEN_LATENCY)));
        h_done_idle : assert ((acq_done == '0) || (!moved && (u_gen.batch_r == '0)));
        h_answered : assert (answered_r == done_r);
        h_delay_idle : assert ((u_gen.batch_r != '0) || (u_gen.delay_r == '0));
        for (int unsigned tile = 0; tile < N_CU; tile++) begin
          assert (!u_gen.batch_r[tile] || (i_acq_req[tile] && !answered_r[tile] && !acq_done[tile]));
          assert (!u_gen.batch_r[tile] || (32'(seen_r[tile]) + 32'(u_gen.delay_r) == GEN_LATENCY));
          assert (!u_gen.batch_r[tile] || !moved || (seen_r[tile] == '0));
          assert ((seen_r[tile] == '0) || u_gen.batch_r[tile] || acq_done[tile]);
          assert (!moved || !active_r[tile] || u_gen.batch_r[tile]);
        end
      end
    end
  end

  // Reachability: a retired value freed by a sweep, a shared done and, with
  // the progress bounds, an advance blocked on a value that is not free
  logic watch_retired_once_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_retired_once_r <= 1'b0;
    end else if (watch_current && !watch_free_r) begin
      watch_retired_once_r <= 1'b1;
    end
  end

  always_comb begin
    if (check) begin
      c_freed : cover (watch_retired_once_r && !watch_current && watch_free_r);
      c_shared_done : cover ((acq_done & (acq_done - 1'b1)) != '0);
      if (PROGRESS) begin
        c_blocked : cover (advance_wait);
      end
    end
  end

  // Properties
  always_comb begin
    if (check) begin
      p_move_by_one : assert (!moved || (gen == gen_r + 1'b1));
      p_move_to_free : assert (!moved || !watch_current || watch_free_r);
      p_start_idle : assert (!sweep_start || (bank_run_r == '0));
      p_done_requested : assert ((acq_done & ~i_acq_req) == '0);
      p_done_once : assert ((acq_done & answered_r) == '0);
      for (int unsigned tile = 0; tile < N_CU; tile++) begin
        assert (!acq_done[tile] || (seen_r[tile] == LAT_W'(GEN_LATENCY + 1)));
      end
    end
  end

endmodule
