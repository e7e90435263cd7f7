// L2 MSHR fill storage and read-out. R beats land in two RAMs, one per sector
// column, at row {MSHR, half}. An MSHR with no burst left open is picked
// round robin, its line is read out in two halves and offered to the
// pipeline as one fill, and the entry table follows the pick, an abandoned
// read and the hand-over.
module rl_l2_mshr_fill
  import rl_pkg::*;
  import rl_l2_mshr_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_beat_valid,
    input  logic        [L2_MSHR_W-1:0] i_beat_idx,
    input  sector_idx_t                 i_beat_sector,
    input  logic        [ SECTOR_W-1:0] i_beat_data,
    input  mshr_line_t                  i_line       [L2_MSHRS],
    input  logic        [ N_SECTOR-1:0] i_sectors    [L2_MSHRS],
    input  logic        [ N_SECTOR-1:0] i_err        [L2_MSHRS],
    input  logic        [ L2_MSHRS-1:0] i_req,
    input  logic                        i_merge_valid,
    input  logic        [L2_MSHR_W-1:0] i_merge_idx,
    output logic                        o_go,
    output logic        [ L2_MSHRS-1:0] o_grant,
    output logic                        o_abort,
    output logic        [L2_MSHR_W-1:0] o_abort_idx,
    output logic                        o_accept,
    output logic        [L2_MSHR_W-1:0] o_accept_idx,
    output logic                        o_fill_valid,
    output l2_fill_t                    o_fill,
    input  logic                        i_fill_ready
);

  localparam int unsigned HALF_SECTORS = N_SECTOR / N_HALF;
  localparam int unsigned HALF_W = HALF_SECTORS * SECTOR_W;
  localparam int unsigned FILL_ROWS = L2_MSHRS * N_HALF;
  localparam int unsigned FILL_ROW_W = $clog2(FILL_ROWS);

  logic     [  FILL_ROW_W-1:0] ram_waddr;
  logic     [HALF_SECTORS-1:0] ram_we;
  logic                        ram_re;
  logic     [  FILL_ROW_W-1:0] ram_raddr;
  logic     [      HALF_W-1:0] ram_rdata;

  logic     [   L2_MSHR_W-1:0] fill_idx;
  logic                        fill_any;
  logic                        fill_start;
  logic                        fill_cancel;
  logic                        fill_go;
  logic                        f1_valid_r;
  logic     [   L2_MSHR_W-1:0] f1_idx_r;
  logic                        f2_valid_r;
  logic     [   L2_MSHR_W-1:0] f2_idx_r;
  logic     [      HALF_W-1:0] half_r;
  logic                        out_load;
  logic                        out_abort;
  logic                        out_valid_r;
  l2_fill_t                    out_r;
  logic                        fill_accept;

  assign ram_waddr = {i_beat_idx, i_beat_sector[SECTOR_IDX_W-1]};

  // Fill storage, one RAM per sector column of a half line. Rows are
  // {MSHR, half}, so a line comes out in two reads. Each beat writes a whole
  // row of one column, which keeps the write enable on a few macro pins
  // instead of a mask that fans out over the full row.
  for (genvar column = 0; column < HALF_SECTORS; column++) begin : g_fill_col
    assign ram_we[column] = i_beat_valid && (i_beat_sector[0] == column[0]);

    rl_ram_1r1w #(
        .DEPTH(FILL_ROWS),
        .WIDTH(SECTOR_W)
    ) u_fill_ram (
        .i_clk  (i_clk),
        .i_re   (ram_re),
        .i_raddr(ram_raddr),
        .o_rdata(ram_rdata[column*SECTOR_W+:SECTOR_W]),
        .i_we   (ram_we[column]),
        .i_waddr(ram_waddr),
        .i_wdata(i_beat_data),
        .i_wmask('1)
    );
  end

  // Fill read-out
  rl_arb_rr_age #(
      .N        (L2_MSHRS),
      .AGE_LIMIT(L2_MSHRS)
  ) u_fill_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_advance  (fill_start),
      .o_grant    (o_grant),
      .o_grant_idx(fill_idx),
      .o_valid    (fill_any)
  );

  // A merge that lands on the entry being picked wins, and the pick is
  // dropped. The entry comes back once its new burst has returned.
  assign fill_start  = fill_any && !f1_valid_r && (!out_valid_r || i_fill_ready);
  assign fill_cancel = i_merge_valid && (i_merge_idx == fill_idx);
  assign fill_go     = fill_start && !fill_cancel;
  assign ram_re      = fill_start || f1_valid_r;
  assign ram_raddr   = f1_valid_r ? {f1_idx_r, 1'b1} : {fill_idx, 1'b0};

  // The output register may still hold an unaccepted fill when the second
  // half arrives. The read is then abandoned and the entry picked again.
  assign fill_accept = out_valid_r && i_fill_ready;
  assign out_load    = f2_valid_r && (!out_valid_r || i_fill_ready);
  assign out_abort   = f2_valid_r && !out_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r  <= 1'b0;
      f2_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      f1_valid_r <= fill_go;
      f2_valid_r <= f1_valid_r;
      if (out_load) begin
        out_valid_r <= 1'b1;
      end else if (i_fill_ready) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    f1_idx_r <= fill_idx;
    f2_idx_r <= f1_idx_r;
    if (f1_valid_r) begin
      half_r <= ram_rdata;
    end
    if (out_load) begin
      out_r.mshr    <= f2_idx_r;
      out_r.laddr   <= i_line[f2_idx_r].laddr;
      out_r.way     <= i_line[f2_idx_r].way;
      out_r.sectors <= i_sectors[f2_idx_r];
      out_r.err     <= i_err[f2_idx_r];
      out_r.window  <= i_line[f2_idx_r].window;
      out_r.gen     <= i_line[f2_idx_r].gen;
      out_r.data    <= {ram_rdata, half_r};
    end
  end

  assign o_go         = fill_go;
  assign o_abort      = out_abort;
  assign o_abort_idx  = f2_idx_r;
  assign o_accept     = fill_accept;
  assign o_accept_idx = out_r.mshr;
  assign o_fill_valid = out_valid_r;
  assign o_fill       = out_r;

`ifndef SYNTHESIS
  // The fill hand-over follows the same rules as a channel
  rl_axi_check #(
      .WIDTH($bits(l2_fill_t))
  ) u_fill_check (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (o_fill_valid),
      .i_ready  (i_fill_ready),
      .i_payload(o_fill)
  );
`endif

endmodule
