// Data array of one L1 tile, one single-port macro per sector column with
// row {set, way}. P1 reads the sectors of a hit or replay, and the fill stage
// writes the sectors of a fill. The two never meet on one column, because P1
// holds a read while the fill writes any of its sectors.
module rl_l1_data
  import rl_pkg::*;
(
    input logic i_clk,
    // Only the checks read the reset
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read by P1, data in the next cycle
    input  logic                              i_read,
    input  logic [L1_SET_W-1:0]               i_read_set,
    input  logic [L1_WAY_W-1:0]               i_read_way,
    input  logic [N_SECTOR-1:0]               i_read_sectors,
    output logic [N_SECTOR-1:0][SECTOR_W-1:0] o_rdata,

    // Write by the fill stage
    input logic                              i_wr_valid,
    input logic [L1_SET_W-1:0]               i_wr_set,
    input logic [L1_WAY_W-1:0]               i_wr_way,
    input logic [N_SECTOR-1:0]               i_wr_sectors,
    input logic [N_SECTOR-1:0][SECTOR_W-1:0] i_wr_data
);

  localparam int unsigned ROW_W = L1_SET_W + L1_WAY_W;
  localparam int unsigned RAM_ROWS = L1_SETS * L1_WAYS;

  for (genvar column = 0; column < N_SECTOR; column++) begin : g_column
    logic             col_write;
    logic             col_read;
    logic [ROW_W-1:0] col_row;

    assign col_write = i_wr_valid && i_wr_sectors[column];
    assign col_read  = i_read && i_read_sectors[column];
    assign col_row   = col_write ? {i_wr_set, i_wr_way} : {i_read_set, i_read_way};

    rl_ram_sp #(
        .DEPTH(RAM_ROWS),
        .WIDTH(SECTOR_W)
    ) u_data (
        .i_clk  (i_clk),
        .i_ce   (col_write || col_read),
        .i_we   (col_write),
        .i_addr (col_row),
        .i_wdata(i_wr_data[column]),
        .o_rdata(o_rdata[column])
    );

`ifndef SYNTHESIS
    a_port_conflict :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(col_write && col_read))
    else $error("rl_l1_data: read and write on one data column");
`endif
  end

endmodule
