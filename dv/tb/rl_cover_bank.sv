// Cover points of an L2 bank pipeline, bound into every rl_l2_pipe
module rl_cover_bank
  import rl_pkg::*;
  import rl_l2_pipe_pkg::*;
(
    // Only some fields of the structures are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Crossbar requests and responses
    input logic  i_req_valid,
    input logic  i_req_ready,
    input xreq_t i_req,
    input logic  i_rsp_valid,
    input xrsp_t i_rsp,

    // Replay queue and write-back buffer
    input logic [RQ_CNT_W-1:0] i_replay_free,
    input logic                i_wb_free,

    // Atomic ALU at P4
    input logic i_atom_valid,
    input logic i_atom_forward,

    // Fills from the MSHR file
    input logic     i_fill_valid,
    input logic     i_fill_ready,
    input l2_fill_t i_fill,

    // Dirty victims and their write responses
    input logic                i_victim_valid,
    input l2_wb_data_t         i_victim,
    input logic                i_wb_release_valid,
    input logic [L2_WB_W-1:0]  i_wb_release_idx,

    // Scrub passes clear stale ways at P3
    input l2_pass_t i_p3,

    input logic [L2_GEN_W-1:0] i_gen

    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned CAS_SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(CAS_SLOTS);

  // Victims in the write-back buffer and their partly valid sectors
  logic [L2_WB-1:0]                victim_held_r;
  logic [L2_WB-1:0][ LADDR_W-1:0]  victim_laddr_r;
  logic [L2_WB-1:0][N_SECTOR-1:0]  victim_partial_r;
  logic [N_SECTOR-1:0]             partial;

  // CAS requests taken by the bank and not yet answered
  logic [CAS_SLOTS-1:0]                cas_valid_r;
  logic [CAS_SLOTS-1:0][LADDR_W-1:0]   cas_laddr_r;
  logic [CAS_SLOTS-1:0][N_SECTOR-1:0]  cas_sectors_r;
  logic [CAS_SLOTS-1:0][CU_W-1:0]      cas_src_r;
  xid_t [CAS_SLOTS-1:0]                cas_id_r;
  logic                                cas_in;
  logic                                cas_free;
  logic [SLOT_W-1:0]                   cas_slot;
  logic [CAS_SLOTS-1:0]                cas_answered;
  logic [CAS_SLOTS-1:0]                cas_meets_victim;

  // Bank view of the generation
  logic [L2_GEN_W-1:0] gen_prev_r;
  logic                wrapped_r;
  logic                scrub_clear;

  always_comb begin
    for (int unsigned sector = 0; sector < N_SECTOR; sector++) begin
      partial[sector] = (i_victim.strb[sector*SECTOR_BYTES+:SECTOR_BYTES] != '0)
                     && (i_victim.strb[sector*SECTOR_BYTES+:SECTOR_BYTES] != '1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_held_r <= '0;
    end else begin
      if (i_wb_release_valid) begin
        victim_held_r[i_wb_release_idx] <= 1'b0;
      end
      if (i_victim_valid) begin
        victim_held_r[i_victim.idx] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_victim_valid) begin
      victim_laddr_r[i_victim.idx]   <= i_victim.laddr;
      victim_partial_r[i_victim.idx] <= partial;
    end
  end

  // A CAS is one beat. A slot is taken when the CAS is accepted and left
  // when the last beat of its response goes out, error responses included.
  assign cas_in = i_req_valid && i_req_ready && i_req.last && (i_req.hdr.op == OP_ATOMIC)
               && (i_req.hdr.aop == AOP_CAS);

  always_comb begin
    for (int unsigned slot = 0; slot < CAS_SLOTS; slot++) begin
      cas_answered[slot] = cas_valid_r[slot] && i_rsp_valid && i_rsp.last && (i_rsp.id == cas_id_r[slot])
                        && (i_rsp.dst == cas_src_r[slot]);
      cas_meets_victim[slot] = 1'b0;
      for (int unsigned entry = 0; entry < L2_WB; entry++) begin
        cas_meets_victim[slot] |= cas_valid_r[slot] && victim_held_r[entry]
                               && (victim_laddr_r[entry] == cas_laddr_r[slot])
                               && ((victim_partial_r[entry] & cas_sectors_r[slot]) != '0);
      end
    end
  end

  always_comb begin
    cas_free = 1'b0;
    cas_slot = '0;
    for (int slot = CAS_SLOTS - 1; slot >= 0; slot--) begin
      if (!cas_valid_r[slot]) begin
        cas_free = 1'b1;
        cas_slot = SLOT_W'(slot);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cas_valid_r <= '0;
    end else begin
      cas_valid_r <= cas_valid_r & ~cas_answered;
      if (cas_in && cas_free) begin
        cas_valid_r[cas_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cas_in && cas_free) begin
      cas_laddr_r[cas_slot]   <= i_req.hdr.laddr;
      cas_sectors_r[cas_slot] <= i_req.hdr.sectors;
      cas_src_r[cas_slot]     <= i_req.src;
      cas_id_r[cas_slot]      <= i_req.hdr.id;
    end
  end

  // The wrap is the move from the last value to 0, and it lasts until the next move
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_prev_r <= '0;
      wrapped_r  <= 1'b0;
    end else begin
      gen_prev_r <= i_gen;
      if (i_gen != gen_prev_r) begin
        wrapped_r <= (i_gen == '0) && (gen_prev_r == L2_GEN_W'(N_GEN - 1));
      end
    end
  end

  assign scrub_clear = i_p3.valid && (i_p3.act == ACT_SCRUB) && (i_p3.scrub_ways != '0);

  default clocking @(posedge i_clk);
  endclocking

  // The bank takes no crossbar request while fewer entries are free than
  // the passes in flight could need, so this is the queue's full mark
  c_replay_queue_full :
  cover property (disable iff (!i_rst_n) i_init_done && (i_replay_free < RQ_CNT_W'(RQ_MARGIN)));

  c_wb_buffer_full :
  cover property (disable iff (!i_rst_n) i_init_done && !i_wb_free);

  c_atomic_forward :
  cover property (disable iff (!i_rst_n) i_atom_valid && i_atom_forward);

  c_l2_fill_error :
  cover property (disable iff (!i_rst_n) i_fill_valid && i_fill_ready && ((i_fill.err & i_fill.sectors) != '0));

  // A CAS needs its whole sector while the line's dirty victim, with that
  // sector only partly valid, waits for its write response
  c_cas_meets_partial_victim :
  cover property (disable iff (!i_rst_n) cas_meets_victim != '0);

  // A stale window line still in the bank after the wrap
  c_gen_wrap_stale_line :
  cover property (disable iff (!i_rst_n) wrapped_r && scrub_clear);

endmodule

bind rl_l2_pipe rl_cover_bank u_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_init_done       (o_init_done),
    .i_req_valid       (i_req_valid),
    .i_req_ready       (o_req_ready),
    .i_req             (i_req),
    .i_rsp_valid       (o_rsp_valid),
    .i_rsp             (o_rsp),
    .i_replay_free     (u_replay.o_free_count),
    .i_wb_free         (i_wb_free),
    .i_atom_valid      (u_data.u_atom.i_valid),
    .i_atom_forward    (u_data.u_atom.i_forward),
    .i_fill_valid      (i_fill_valid),
    .i_fill_ready      (o_fill_ready),
    .i_fill            (i_fill),
    .i_victim_valid    (o_wb_data_valid),
    .i_victim          (o_wb_data),
    .i_wb_release_valid(i_wb_release_valid),
    .i_wb_release_idx  (i_wb_release_idx),
    .i_p3              (u_stage.p3_r),
    .i_gen             (i_gen)
);
