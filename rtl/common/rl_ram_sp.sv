// Single-port RAM with a registered read port. Arrays of more than 4,096 bits
// are built from ASAP7 fakeram macros in synthesis; simulation always uses the
// model below. Read data is valid only in the cycle after a read, and is
// poisoned otherwise so that a late sample shows up in simulation.
module rl_ram_sp #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 256,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_ce,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  // Macro tiling, used only by the synthesis build
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned BITS = DEPTH * WIDTH;
  localparam bit USE_MACRO = (BITS > 4096);
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = (WIDTH % 256 == 0) ? 256 : 128;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = WIDTH / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned MACRO_ADDR_W = 8;
  localparam int unsigned LOW_W = (ADDR_W < MACRO_ADDR_W) ? ADDR_W : MACRO_ADDR_W;
  /* verilator lint_on UNUSEDPARAM */

`ifdef SYNTHESIS
  if (USE_MACRO) begin : g_macro
    logic [MACRO_WIDTH-1:0] row_rdata[ROWS][COLS];
    logic [ROW_W-1:0]       row_sel_r;

    // A shallower array leaves the top rows of its macros unused
    if ((DEPTH > MACRO_DEPTH && DEPTH % MACRO_DEPTH != 0) || WIDTH % MACRO_WIDTH != 0) begin : g_bad_shape
      $error("rl_ram_sp: no macro tiling for this shape");
    end

    always_ff @(posedge i_clk) begin
      if (i_ce) begin
        row_sel_r <= (ROWS > 1) ? ROW_W'(i_addr >> 8) : '0;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_ce;
      assign row_ce = i_ce && ((ROWS == 1) || (ROW_W'(i_addr >> 8) == ROW_W'(row)));
      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (MACRO_WIDTH == 256) begin : g_256
          fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_ce),
            .we_in  (i_we),
            .addr_in(MACRO_ADDR_W'(i_addr[LOW_W-1:0])),
            .wd_in  (i_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[row][col])
          );
        end else begin : g_128
          fakeram_256x128 u_macro (
            .clk    (i_clk),
            .ce_in  (row_ce),
            .we_in  (i_we),
            .addr_in(MACRO_ADDR_W'(i_addr[LOW_W-1:0])),
            .wd_in  (i_wdata[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[row][col])
          );
        end
      end
    end

    always_comb begin
      o_rdata = '0;
      for (int unsigned col = 0; col < COLS; col++) begin
        o_rdata[col*MACRO_WIDTH+:MACRO_WIDTH] = row_rdata[row_sel_r][col];
      end
    end
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    // Read data lives for one cycle only
    always_ff @(posedge i_clk) begin
      if (i_ce && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end else begin
        rdata_r <= WIDTH'({(WIDTH + 31) / 32{32'hDEAD_BEEF}});
      end
    end

    assign o_rdata = rdata_r;
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_ce |-> (32'(i_addr) < DEPTH))
  else $error("rl_ram_sp: address out of range");

  a_ctrl_known :
  assert property (@(posedge i_clk) !$isunknown(i_ce) && (!i_ce || !$isunknown({i_we, i_addr})))
  else $error("rl_ram_sp: unknown control");
`endif

endmodule
