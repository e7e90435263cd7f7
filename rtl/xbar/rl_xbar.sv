// Crossbar between the four L1 tiles and the four L2 banks. Requests go into
// one queue per source and bank and are picked per bank by an age-aware round
// robin that keeps the beats of a store together. Responses go into one queue
// per bank and tile, so a stalled tile never blocks another, and every beat
// that leaves such a queue returns a credit to its bank.
module rl_xbar
  import rl_pkg::*;
(
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic  [  N_CU-1:0]             i_req_valid,
  input  logic  [  N_CU-1:0][BANK_W-1:0] i_req_bank,
  input  xreq_t [  N_CU-1:0]             i_req,
  output logic  [  N_CU-1:0][N_BANK-1:0] o_req_ready,
  output logic  [  N_CU-1:0][N_BANK-1:0] o_req_grant,
  output logic  [  N_CU-1:0]             o_rsp_valid,
  output xrsp_t [  N_CU-1:0]             o_rsp,
  input  logic  [  N_CU-1:0]             i_rsp_ready,
  output logic  [N_BANK-1:0]             o_bank_req_valid,
  output xreq_t [N_BANK-1:0]             o_bank_req,
  input  logic  [N_BANK-1:0]             i_bank_req_ready,
  input  logic  [N_BANK-1:0][  N_CU-1:0] i_bank_rsp_room,
  input  logic  [N_BANK-1:0]             i_bank_rsp_valid,
  input  xrsp_t [N_BANK-1:0]             i_bank_rsp,
  output logic  [N_BANK-1:0][  N_CU-1:0] o_bank_rsp_credit
);

  logic [N_BANK-1:0][  N_CU-1:0] req_push;
  logic [N_BANK-1:0][  N_CU-1:0] req_ready;
  logic [N_BANK-1:0][  N_CU-1:0] req_grant;
  logic [  N_CU-1:0][N_BANK-1:0] rsp_push;
  logic [  N_CU-1:0][N_BANK-1:0] rsp_credit;

  // Request steering
  always_comb begin
    for (int unsigned bank = 0; bank < N_BANK; bank++) begin
      for (int unsigned src = 0; src < N_CU; src++) begin
        req_push[bank][src] = i_req_valid[src] && (i_req_bank[src] == BANK_W'(bank)) &&
            req_ready[bank][src];
        o_req_ready[src][bank] = req_ready[bank][src];
        o_req_grant[src][bank] = req_grant[bank][src];
      end
    end
  end

  // Bank inputs
  for (genvar bank = 0; bank < N_BANK; bank++) begin : g_req_bank
    rl_xbar_req_bank u_req_bank (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (req_push[bank]),
      .i_push_beat(i_req),
      .o_ready    (req_ready[bank]),
      .i_room     (i_bank_rsp_room[bank]),
      .o_req_valid(o_bank_req_valid[bank]),
      .o_req      (o_bank_req[bank]),
      .i_req_ready(i_bank_req_ready[bank]),
      .o_grant    (req_grant[bank])
    );
  end

  // Response steering
  always_comb begin
    for (int unsigned dst = 0; dst < N_CU; dst++) begin
      for (int unsigned bank = 0; bank < N_BANK; bank++) begin
        rsp_push[dst][bank] = i_bank_rsp_valid[bank] && (i_bank_rsp[bank].dst == CU_W'(dst));
        o_bank_rsp_credit[bank][dst] = rsp_credit[dst][bank];
      end
    end
  end

  // Tile ports
  for (genvar dst = 0; dst < N_CU; dst++) begin : g_rsp_port
    rl_xbar_rsp_port u_rsp_port (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rsp_push[dst]),
      .i_push_beat(i_bank_rsp),
      .o_rsp_valid(o_rsp_valid[dst]),
      .o_rsp      (o_rsp[dst]),
      .i_rsp_ready(i_rsp_ready[dst]),
      .o_credit   (rsp_credit[dst])
    );
  end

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

  logic [  N_CU-1:0]           check_req_wait;
  logic [  N_CU-1:0]           check_rsp_wait;
  logic [N_BANK-1:0]           check_bank_wait;
  logic [N_BANK-1:0]           check_bank_take;
  logic [N_BANK-1:0]           check_bank_last;

  // Open multi-beat request per bank
  logic [N_BANK-1:0]           check_open_r;
  logic [N_BANK-1:0][CU_W-1:0] check_src_r;

  always_comb begin
    for (int unsigned src = 0; src < N_CU; src++) begin
      check_req_wait[src] = i_req_valid[src] && !o_req_ready[src][i_req_bank[src]];
      check_rsp_wait[src] = o_rsp_valid[src] && !i_rsp_ready[src];
    end
    for (int unsigned bank = 0; bank < N_BANK; bank++) begin
      check_bank_wait[bank] = o_bank_req_valid[bank] && !i_bank_req_ready[bank];
      check_bank_take[bank] = o_bank_req_valid[bank] && i_bank_req_ready[bank];
      check_bank_last[bank] = check_bank_take[bank] && o_bank_req[bank].last;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned bank = 0; bank < N_BANK; bank++) begin
      if (!i_rst_n) begin
        check_open_r[bank] <= 1'b0;
        check_src_r[bank]  <= '0;
      end else if (check_bank_take[bank]) begin
        check_open_r[bank] <= !o_bank_req[bank].last;
        check_src_r[bank]  <= o_bank_req[bank].src;
      end
    end
  end

  // The tile side of the request handshake is checked here as well.
  for (genvar src = 0; src < N_CU; src++) begin : g_check_src
    a_req_stable :
    assert property (check_req_wait[src] |=> (i_req_valid[src] && $stable(i_req_bank[src])))
    else $error("rl_xbar: tile %0d withdrew or moved a request", src);

    a_req_beat_stable :
    assert property (check_req_wait[src] |=> $stable(i_req[src]))
    else $error("rl_xbar: tile %0d changed a request before it was accepted", src);

    a_rsp_stable :
    assert property (check_rsp_wait[src] |=> (o_rsp_valid[src] && $stable(o_rsp[src])))
    else $error("rl_xbar: response to tile %0d changed while stalled", src);
  end

  for (genvar bank = 0; bank < N_BANK; bank++) begin : g_check_bank
    a_bank_lock :
    assert property ((o_bank_req_valid[bank] && check_open_r[bank]) |->
                     (o_bank_req[bank].src == check_src_r[bank]))
    else $error("rl_xbar: bank %0d got another source inside a request", bank);

    a_bank_req_held :
    assert property (check_bank_wait[bank] |=> o_bank_req_valid[bank])
    else $error("rl_xbar: request to bank %0d withdrawn while stalled", bank);

    a_bank_req_stable :
    assert property (check_bank_wait[bank] |=> $stable(o_bank_req[bank]))
    else $error("rl_xbar: request to bank %0d changed while stalled", bank);

    a_grant_valid :
    assert property (past_valid_r && (req_grant[bank] != '0) |-> $past(check_bank_last[bank]))
    else $error("rl_xbar: grant at bank %0d without a taken last beat", bank);
  end
`endif

endmodule
