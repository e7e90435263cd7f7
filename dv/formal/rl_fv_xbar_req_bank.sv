// Formal harness of rl_xbar_req_bank: per-source order, nothing lost or
// duplicated. The beats of one watched source carry a running number in
// their low data bits, and the bank must take them in that order.
module rl_fv_xbar_req_bank
  import rl_pkg::*;
#(
    localparam int unsigned SEQ_W = 3,
    localparam int unsigned HELD_MAX = XREQ_DEPTH + 1
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic  [N_CU-1:0] i_push,
    input xreq_t [N_CU-1:0] i_push_beat,
    input logic  [N_CU-1:0] i_room,
    input logic             i_req_ready,
    // Source whose order is checked, any source but fixed for the run
    input logic  [CU_W-1:0] i_watch
);

  logic  [N_CU-1:0] ready;
  logic             req_valid;
  xreq_t            req;
  logic  [N_CU-1:0] grant;

  rl_xbar_req_bank u_bank (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_push),
      .i_push_beat(i_push_beat),
      .o_ready    (ready),
      .i_room     (i_room),
      .o_req_valid(req_valid),
      .o_req      (req),
      .i_req_ready(i_req_ready),
      .o_grant    (grant)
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

  // Sources: push only when ready, and a first beat is followed by its last
  logic [ N_CU-1:0] open_r;
  logic [ CU_W-1:0] watch_r;
  logic [SEQ_W-1:0] pushed_r;
  logic [SEQ_W-1:0] taken_r;
  logic             watch_push;
  logic             watch_take;

  assign watch_push = i_push[i_watch];
  assign watch_take = req_valid && i_req_ready && (req.src == i_watch);

  always_ff @(posedge i_clk) begin
    watch_r <= i_watch;
    if (!i_rst_n) begin
      open_r   <= '0;
      pushed_r <= '0;
      taken_r  <= '0;
    end else begin
      for (int unsigned src = 0; src < N_CU; src++) begin
        if (i_push[src]) begin
          open_r[src] <= !i_push_beat[src].last;
        end
      end
      if (watch_push) begin
        pushed_r <= pushed_r + 1'b1;
      end
      if (watch_take) begin
        taken_r <= taken_r + 1'b1;
      end
    end
  end

  always_comb begin
    if (started) begin
      assume (i_watch == watch_r);
    end
    if (check) begin
      assume ((i_push & ~ready) == '0);
      assume (!watch_push || (i_push_beat[i_watch].data[SEQ_W-1:0] == pushed_r));
      for (int unsigned src = 0; src < N_CU; src++) begin
        assume (!i_push[src] || !open_r[src] || i_push_beat[src].last);
      end
    end
  end

  // Properties
  logic [SEQ_W-1:0] held;
  assign held = pushed_r - taken_r;

  always_comb begin
    if (check) begin
      p_order : assert (!watch_take || (req.data[SEQ_W-1:0] == taken_r));
      p_held : assert (held <= SEQ_W'(HELD_MAX));
    end
  end

  // Reachability: a queue filled, and beats taken after a wrap of the count
  always_comb begin
    if (check) begin
      c_full : cover (held == SEQ_W'(HELD_MAX));
      c_wrap : cover (watch_take && (taken_r == '1));
    end
  end

endmodule
