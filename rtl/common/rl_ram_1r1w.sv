// Register file with one registered read port and one write port with a
// per-bit write mask. Arrays of more than 4,096 bits are built from ASAP7
// fakeregfile_64x64 macros in synthesis. A read of the address written in the
// same cycle returns the old contents, so callers bypass their own writes.
module rl_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_re,
  input  logic [ADDR_W-1:0] i_raddr,
  output logic [WIDTH-1:0]  o_rdata,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_waddr,
  input  logic [WIDTH-1:0]  i_wdata,
  input  logic [WIDTH-1:0]  i_wmask
);

  // Macro tiling, used only by the synthesis build
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam bit USE_MACRO = (BITS > 4096);
  localparam int unsigned MACRO_DEPTH = 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned MACRO_ADDR_W = 6;
  localparam int unsigned LOW_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;
  /* verilator lint_on UNUSEDPARAM */

`ifdef SYNTHESIS
  if (USE_MACRO) begin : g_macro
    logic [MACRO_WIDTH-1:0] row_rdata[ROWS][COLS];
    logic [ROW_W-1:0]       row_sel_r;
    logic [PAD_W-1:0]       wdata_pad;
    logic [PAD_W-1:0]       wmask_pad;
    // Padding columns past WIDTH are read and dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0]       rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */

    // A shallower array leaves the top rows of its macros unused
    if (DEPTH > MACRO_DEPTH && DEPTH % MACRO_DEPTH != 0) begin : g_bad_shape
      $error("rl_ram_1r1w: depth must be a multiple of 64 for macros");
    end

    assign wdata_pad = PAD_W'(i_wdata);
    assign wmask_pad = PAD_W'(i_wmask);

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        row_sel_r <= (ROWS > 1) ? ROW_W'(i_raddr >> 6) : '0;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_re;
      logic row_we;
      assign row_re = i_re && ((ROWS == 1) || (ROW_W'(i_raddr >> 6) == ROW_W'(row)));
      assign row_we = i_we && ((ROWS == 1) || (ROW_W'(i_waddr >> 6) == ROW_W'(row)));
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_64x64 u_macro (
          .rclk     (i_clk),
          .wclk     (i_clk),
          .ren_in   (row_re),
          .raddr_in (MACRO_ADDR_W'(i_raddr[LOW_W-1:0])),
          .rdata_out(row_rdata[row][col]),
          .wen_in   (row_we),
          .waddr_in (MACRO_ADDR_W'(i_waddr[LOW_W-1:0])),
          .wdata_in (wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (wmask_pad[col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    always_comb begin
      rdata_pad = '0;
      for (int unsigned col = 0; col < COLS; col++) begin
        rdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH] = row_rdata[row_sel_r][col];
      end
    end

    assign o_rdata = rdata_pad[WIDTH-1:0];
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end else begin
        rdata_r <= WIDTH'({(WIDTH + 31) / 32{32'hDEAD_BEEF}});
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) (i_re |-> (32'(i_raddr) < DEPTH)) and (i_we |-> (32'(i_waddr) < DEPTH)))
  else $error("rl_ram_1r1w: address out of range");

  a_ctrl_known :
  assert property (@(posedge i_clk) !$isunknown({i_re, i_we}))
  else $error("rl_ram_1r1w: unknown control");
`endif

endmodule
