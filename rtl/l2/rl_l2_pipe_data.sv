// Data side of the L2 bank pipeline (P3 to P5). P3 reads the sector columns
// and the byte-valid row, P4 merges store and fill data, runs the atomic ALU,
// hands victims to the write-back buffer and sends the first response beat,
// and P5 writes the merged sectors back, with an atomic's new word merged from
// the ALU register, sends the second beat of a two-half load and hands a
// window store or atomic to the write-through unit.
module rl_l2_pipe_data
  import rl_pkg::*;
  import rl_l2_pipe_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Each stage uses only part of the pass it is given
    /* verilator lint_off UNUSEDSIGNAL */
    input  l2_pass_t                       i_p3,
    input  l2_pass_t                       i_p4,
    input  l2_pass_t                       i_p5,
    /* verilator lint_on UNUSEDSIGNAL */
    // Payload and fill data used at P4
    output logic        [L2_PAYLOAD_W-1:0] o_pl_idx,
    input  logic        [      LINE_W-1:0] i_pl_data,
    input  logic        [  LINE_BYTES-1:0] i_pl_mask,
    input  logic        [      LINE_W-1:0] i_fill_data,
    // Atomic operands used at P3
    output logic        [L2_PAYLOAD_W-1:0] o_op_idx,
    input  logic        [      LINE_W-1:0] i_op_data,
    // Tag state written at P4, with store fullness resolved
    output l2_way_t                        o_p4_state,
    // Dirty victim
    output logic                           o_wb_data_valid,
    output l2_wb_data_t                    o_wb_data,
    // Responses
    output logic                           o_rsp_valid,
    output xrsp_t                          o_rsp,
    // Write-through acknowledgment answered at P4, and new write-throughs at P5
    input  l2_wt_ack_t                     i_ack,
    output logic                           o_ack_take,
    output logic                           o_wt_push_valid,
    output l2_wt_req_t                     o_wt_push
);

  localparam int unsigned BV_W = LINE_BYTES;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned SLOT_W = 32;

  logic  [  N_SECTOR-1:0] col_rd;
  logic  [  N_SECTOR-1:0] col_wr;
  logic  [     ROW_W-1:0] rd_row;
  logic  [     ROW_W-1:0] wr_row;
  logic  [  SECTOR_W-1:0] col_rdata    [N_SECTOR];
  logic  [  SECTOR_W-1:0] col_wdata_r  [N_SECTOR];
  logic  [  SECTOR_W-1:0] col_wdata    [N_SECTOR];
  logic  [  SECTOR_W-1:0] col_wdata_out[N_SECTOR];
  logic                   bv_rd;
  logic                   bv_wr;
  logic  [      BV_W-1:0] bv_rdata;
  logic  [      BV_W-1:0] bv_wdata_r;
  logic  [      BV_W-1:0] bv_wdata;

  logic  [    LINE_W-1:0] line_old;
  logic  [    LINE_W-1:0] line_new;
  logic  [      BV_W-1:0] bv_new;
  logic  [  N_SECTOR-1:0] full_new;

  logic                   beat0;
  logic                   beat1;
  logic                   first_half;
  xrsp_t                  rsp_nxt;
  logic                   rsp_valid_r;
  xrsp_t                  rsp_r;
  logic  [    BEAT_W-1:0] hold_r;

  logic  [    WORD_W-1:0] operand_nxt;
  logic  [    WORD_W-1:0] compare_nxt;
  logic  [    WORD_W-1:0] operand_r;
  logic  [    WORD_W-1:0] compare_r;
  logic                   atom_valid;
  logic  [    WORD_W-1:0] array_word;
  logic  [    WORD_W-1:0] atom_old;
  logic  [    WORD_W-1:0] atom_result;

  logic  [LINE_BYTES-1:0] wt_strb_nxt;
  logic  [LINE_BYTES-1:0] wt_strb_r;
  logic  [    WORD_W-1:0] wt_old_r;

  // Array ports: P3 reads, P5 writes
  assign rd_row = {l2_set_of(i_p3.desc.hdr.laddr), i_p3.way};
  assign wr_row = {l2_set_of(i_p5.desc.hdr.laddr), i_p5.way};
  assign col_rd = i_p3.valid ? i_p3.rd_cols : '0;
  assign col_wr = i_p5.valid ? i_p5.wr_cols : '0;
  assign bv_rd  = i_p3.valid && i_p3.rd_bv;
  assign bv_wr  = i_p5.valid && i_p5.wr_bv;

  for (genvar col = 0; col < N_SECTOR; col++) begin : g_col
    rl_ram_sp #(
        .DEPTH(L2_SETS * L2_WAYS),
        .WIDTH(SECTOR_W)
    ) u_data (
        .i_clk  (i_clk),
        .i_ce   (col_rd[col] || col_wr[col]),
        .i_we   (col_wr[col]),
        .i_addr (col_wr[col] ? wr_row : rd_row),
        .i_wdata(col_wdata_out[col]),
        .o_rdata(col_rdata[col])
    );
  end

  rl_ram_sp #(
      .DEPTH(L2_SETS * L2_WAYS),
      .WIDTH(BV_W)
  ) u_byte_valid (
      .i_clk  (i_clk),
      .i_ce   (bv_rd || bv_wr),
      .i_we   (bv_wr),
      .i_addr (bv_wr ? wr_row : rd_row),
      .i_wdata(bv_wdata_r),
      .o_rdata(bv_rdata)
  );

  // Atomic operand and CAS compare value, from the two sectors of the half
  assign o_op_idx = i_p3.desc.pidx;

  always_comb begin
    logic [1:0] sector;
    logic [1:0] other;
    sector      = sector_of(i_p3.desc.hdr.sectors);
    other       = sector ^ 2'b01;
    operand_nxt = word_of(i_op_data[sector*SECTOR_W+:SECTOR_W], i_p3.desc.word);
    compare_nxt = word_of(i_op_data[other*SECTOR_W+:SECTOR_W], i_p3.desc.word);
  end

  always_ff @(posedge i_clk) begin
    if (i_p3.valid && (i_p3.act == ACT_ATOMIC)) begin
      operand_r <= operand_nxt;
      compare_r <= compare_nxt;
    end
  end

  // P4 merge
  assign o_pl_idx = i_p4.desc.pidx;

  always_comb begin
    for (int unsigned col = 0; col < N_SECTOR; col++) begin
      line_old[col*SECTOR_W+:SECTOR_W] = col_rdata[col];
    end
  end

  always_comb begin
    line_new = line_old;
    bv_new   = bv_rdata;
    full_new = i_p4.tw_state.full;
    for (int unsigned sector = 0; sector < N_SECTOR; sector++) begin
      logic [SECTOR_BE_W-1:0] old_bv;
      logic [SECTOR_BE_W-1:0] keep;
      logic [SECTOR_BE_W-1:0] store_be;
      old_bv   = bv_rdata[sector*SECTOR_BE_W+:SECTOR_BE_W];
      store_be = i_pl_mask[sector*SECTOR_BE_W+:SECTOR_BE_W];
      if (i_p4.base_full[sector]) begin
        keep = '1;
      end else if (i_p4.base_valid[sector]) begin
        keep = old_bv;
      end else begin
        keep = '0;
      end

      // Store bytes win; the sector is full once every byte is valid
      if ((i_p4.act == ACT_STORE) && i_p4.wr_cols[sector]) begin
        bv_new[sector*SECTOR_BE_W+:SECTOR_BE_W] = keep | store_be;
        full_new[sector]                        = &(keep | store_be);
        for (int unsigned byte_idx = 0; byte_idx < SECTOR_BE_W; byte_idx++) begin
          if (store_be[byte_idx]) begin
            line_new[(sector*SECTOR_BE_W+byte_idx)*8+:8] =
              i_pl_data[(sector*SECTOR_BE_W+byte_idx)*8+:8];
          end
        end
      end

      // Fill bytes only where nothing valid is cached
      if ((i_p4.act == ACT_FILL) && i_p4.wr_cols[sector]) begin
        for (int unsigned byte_idx = 0; byte_idx < SECTOR_BE_W; byte_idx++) begin
          if (!keep[byte_idx]) begin
            line_new[(sector*SECTOR_BE_W+byte_idx)*8+:8] =
              i_fill_data[(sector*SECTOR_BE_W+byte_idx)*8+:8];
          end
        end
      end
    end
  end

  always_comb begin
    o_p4_state      = i_p4.tw_state;
    o_p4_state.full = full_new;
    bv_wdata        = bv_new;
    for (int unsigned col = 0; col < N_SECTOR; col++) begin
      col_wdata[col] = line_new[col*SECTOR_W+:SECTOR_W];
    end
  end

  // A forwarded atomic read nothing at P3. Its sector is the one the atomic
  // ahead of it holds here for P5, so the register keeps it.
  always_ff @(posedge i_clk) begin
    if (i_p4.valid) begin
      for (int unsigned col = 0; col < N_SECTOR; col++) begin
        if (i_p4.wr_cols[col] && !i_p4.forward) begin
          col_wdata_r[col] <= col_wdata[col];
        end
      end
      if (i_p4.wr_bv) begin
        bv_wdata_r <= bv_wdata;
      end
    end
  end

  // Atomic ALU at P4
  assign atom_valid = i_p4.valid && (i_p4.act == ACT_ATOMIC);
  assign array_word = word_of(col_rdata[sector_of(i_p4.desc.hdr.sectors)], i_p4.desc.word);

  rl_l2_atom u_atom (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (atom_valid),
      .i_aop       (i_p4.desc.hdr.aop),
      .i_asize     (i_p4.desc.hdr.asize),
      .i_forward   (i_p4.forward),
      .i_array_word(array_word),
      .i_operand   (operand_r),
      .i_compare   (compare_r),
      .o_old       (atom_old),
      .o_result    (atom_result)
  );

  // P5 write data, with the new word merged in after the ALU register
  always_comb begin
    for (int unsigned col = 0; col < N_SECTOR; col++) begin
      col_wdata_out[col] = col_wdata_r[col];
      if (i_p5.valid && (i_p5.act == ACT_ATOMIC) && i_p5.desc.hdr.sectors[col]) begin
        col_wdata_out[col] =
            merge_word(col_wdata_r[col], atom_result, i_p5.desc.word, i_p5.desc.hdr.asize);
      end
    end
  end

  // Dirty victim to the write-back buffer
  always_comb begin
    o_wb_data_valid = i_p4.valid && i_p4.evict;
    o_wb_data.idx   = i_p4.wb_idx;
    o_wb_data.laddr = i_p4.victim_laddr;
    o_wb_data.data  = line_old;
    for (int unsigned sector = 0; sector < N_SECTOR; sector++) begin
      if (!i_p4.victim_dirty[sector]) begin
        o_wb_data.strb[sector*SECTOR_BE_W+:SECTOR_BE_W] = '0;
      end else if (i_p4.victim_full[sector]) begin
        o_wb_data.strb[sector*SECTOR_BE_W+:SECTOR_BE_W] = '1;
      end else begin
        o_wb_data.strb[sector*SECTOR_BE_W+:SECTOR_BE_W] = bv_rdata[sector*SECTOR_BE_W+:SECTOR_BE_W];
      end
    end
  end

  // Response beats: the first at P4, the second of a two-half load at P5
  assign beat0      = i_p4.valid && (i_p4.beats != '0);
  assign beat1      = i_p5.valid && (i_p5.act == ACT_LOAD_HIT) && (i_p5.beats == 2'd2);
  assign first_half = (i_p4.desc.hdr.sectors[1:0] == '0);

  always_comb begin
    rsp_nxt = '0;
    if (beat1) begin
      rsp_nxt.id   = i_p5.desc.hdr.id;
      rsp_nxt.op   = i_p5.desc.hdr.op;
      rsp_nxt.dst  = i_p5.desc.src;
      rsp_nxt.half = 1'b1;
      rsp_nxt.last = 1'b1;
      rsp_nxt.data = hold_r;
    end else begin
      rsp_nxt.id   = i_p4.desc.hdr.id;
      rsp_nxt.op   = i_p4.desc.hdr.op;
      rsp_nxt.dst  = i_p4.desc.src;
      rsp_nxt.half = (i_p4.desc.hdr.op == OP_STORE) ? 1'b0 : first_half;
      rsp_nxt.err  = (i_p4.act == ACT_RSP_ERR);
      rsp_nxt.last = (i_p4.beats == 2'd1);
      if (i_p4.act == ACT_ACK) begin
        rsp_nxt.id   = i_ack.rsp.id;
        rsp_nxt.op   = i_ack.rsp.op;
        rsp_nxt.dst  = i_ack.rsp.dst;
        rsp_nxt.half = i_ack.rsp.half;
        rsp_nxt.err  = i_ack.err;
        if (i_ack.rsp.op == OP_ATOMIC) begin
          rsp_nxt.data = {2{merge_word('0, i_ack.rsp.old, i_ack.rsp.word, i_ack.rsp.asize)}};
        end
      end else if (i_p4.act == ACT_LOAD_HIT) begin
        rsp_nxt.data = line_old[first_half*BEAT_W+:BEAT_W];
      end else if (i_p4.act == ACT_ATOMIC) begin
        // The old word lands in its lanes whichever sector of the half it is in
        rsp_nxt.data = {2{merge_word('0, atom_old, i_p4.desc.word, i_p4.desc.hdr.asize)}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= beat0 || beat1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat0 || beat1) begin
      rsp_r <= rsp_nxt;
    end
    if (beat0) begin
      hold_r <= line_old[BEAT_W+:BEAT_W];
    end
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp       = rsp_r;

  assign o_ack_take  = i_p4.valid && (i_p4.act == ACT_ACK);

  // Write-through: bytes a store wrote, or the word an atomic wrote
  always_comb begin
    logic [1:0] sector;
    sector      = sector_of(i_p4.desc.hdr.sectors);
    wt_strb_nxt = '0;
    if (i_p4.act == ACT_STORE) begin
      wt_strb_nxt = i_pl_mask;
    end else begin
      for (int unsigned slot = 0; slot < N_WORD; slot++) begin
        if ((WORD_IDX_W'(slot) == i_p4.desc.word)
            || (i_p4.desc.hdr.asize && (WORD_IDX_W'(slot) == (i_p4.desc.word | WORD_IDX_W'(1))))) begin
          wt_strb_nxt[(32'(sector)*N_WORD+slot)*4+:4] = '1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_p4.valid && i_p4.wt) begin
      wt_strb_r <= wt_strb_nxt;
      wt_old_r  <= atom_old;
    end
  end

  always_comb begin
    o_wt_push_valid = i_p5.valid && i_p5.wt;
    o_wt_push = '0;
    o_wt_push.laddr = i_p5.desc.hdr.laddr;
    o_wt_push.strb = wt_strb_r;
    o_wt_push.rsp.id = i_p5.desc.hdr.id;
    o_wt_push.rsp.op = i_p5.desc.hdr.op;
    o_wt_push.rsp.dst = i_p5.desc.src;
    o_wt_push.rsp.half = (i_p5.desc.hdr.op == OP_STORE) ? 1'b0 : (i_p5.desc.hdr.sectors[1:0] == '0);
    o_wt_push.rsp.asize = i_p5.desc.hdr.asize;
    o_wt_push.rsp.word = i_p5.desc.word;
    o_wt_push.rsp.old = wt_old_r;
    for (int unsigned col = 0; col < N_SECTOR; col++) begin
      o_wt_push.data[col*SECTOR_W+:SECTOR_W] = col_wdata_out[col];
    end
  end

  function automatic logic [1:0] sector_of(input logic [N_SECTOR-1:0] sectors);
    logic [1:0] sector;
    sector = '0;
    for (int unsigned idx = 0; idx < N_SECTOR; idx++) begin
      if (sectors[idx]) begin
        sector = 2'(idx);
      end
    end
    return sector;
  endfunction

  // A 64-bit word starts at an even index. A 32-bit atomic uses the low half.
  function automatic logic [WORD_W-1:0] word_of(input logic [SECTOR_W-1:0] sector,
                                                input logic [WORD_IDX_W-1:0] word);
    logic [WORD_IDX_W-1:0] upper;
    upper = word | WORD_IDX_W'(1);
    return {sector[upper*SLOT_W+:SLOT_W], sector[word*SLOT_W+:SLOT_W]};
  endfunction

  function automatic logic [SECTOR_W-1:0] merge_word(
      input logic [SECTOR_W-1:0] sector, input logic [WORD_W-1:0] value,
      input logic [WORD_IDX_W-1:0] word, input logic asize);
    logic [SECTOR_W-1:0] merged;
    merged = sector;
    for (int unsigned slot = 0; slot < N_WORD; slot++) begin
      if (WORD_IDX_W'(slot) == word) begin
        merged[slot*SLOT_W+:SLOT_W] = value[SLOT_W-1:0];
      end else if (asize && (WORD_IDX_W'(slot) == (word | WORD_IDX_W'(1)))) begin
        merged[slot*SLOT_W+:SLOT_W] = value[WORD_W-1:SLOT_W];
      end
    end
    return merged;
  endfunction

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

  a_atomic_forward_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    atom_valid && i_p4.forward |-> i_p5.valid && (i_p5.act == ACT_ATOMIC)
                                   && (i_p5.desc.hdr.laddr == i_p4.desc.hdr.laddr)
                                   && same_word(
      i_p5.desc, i_p4.desc
  ))
  else
    $error("rl_l2_pipe_data: atomic forwarded from anything but the atomic just ahead on its word");

  a_atomic_read_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    past_valid_r && atom_valid && !i_p4.forward |-> (($past(
      col_rd
  ) & i_p4.desc.hdr.sectors) != '0))
  else $error("rl_l2_pipe_data: atomic without its sector read at P3");

  a_atomic_writes_sector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    atom_valid |-> (i_p4.wr_cols == i_p4.desc.hdr.sectors) && !i_p4.wr_bv && !i_p4.evict)
  else $error("rl_l2_pipe_data: atomic writes anything but its one sector");

  a_no_read_write_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((col_rd & col_wr) == '0) && !(bv_rd && bv_wr))
  else $error("rl_l2_pipe_data: P3 read and P5 write of one macro in one cycle");

  a_one_beat_a_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(beat0 && beat1))
  else $error("rl_l2_pipe_data: two response beats in one cycle");

  a_rsp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_rsp_valid))
  else $error("rl_l2_pipe_data: unknown response valid");

  a_wb_strb_in_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_data_valid |-> (i_p4.victim_dirty != '0))
  else $error("rl_l2_pipe_data: clean victim sent to the write-back buffer");
`endif

endmodule
