// Simulation models of the ASAP7 fakeram and fakeregfile macros for netlist simulation.
// Read data is unknown after any cycle without a read, which is all the RAM wrappers
// rely on. A read of the row written in the same cycle returns the old row.
/* verilator lint_off DECLFILENAME */

module rl_macro_model #(
    parameter ADDR_W = 8,
    parameter WIDTH  = 256
) (
    input                   i_rclk,
    input                   i_re,
    input      [ADDR_W-1:0] i_raddr,
    output reg [ WIDTH-1:0] o_rdata,
    input                   i_wclk,
    input                   i_we,
    input      [ADDR_W-1:0] i_waddr,
    input      [ WIDTH-1:0] i_wdata,
    input      [ WIDTH-1:0] i_wmask
);

  localparam DEPTH = 1 << ADDR_W;

  reg [WIDTH-1:0] mem_r[0:DEPTH-1];

  always @(posedge i_wclk) begin
    if (i_we) begin
      mem_r[i_waddr] <= (mem_r[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
    end
  end

  always @(posedge i_rclk) begin
    if (i_re) begin
      o_rdata <= mem_r[i_raddr];
    end else begin
      o_rdata <= {WIDTH{1'bx}};
    end
  end

endmodule

// Single-port macros with the pins of their Liberty views. A cycle with ce_in
// and we_in writes the whole row, and one with ce_in alone reads it.

module fakeram7_256x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  rl_macro_model #(
      .ADDR_W(8),
      .WIDTH (256)
  ) u_model (
      .i_rclk (clk),
      .i_re   (ce_in && !we_in),
      .i_raddr(addr_in),
      .o_rdata(rd_out),
      .i_wclk (clk),
      .i_we   (ce_in && we_in),
      .i_waddr(addr_in),
      .i_wdata(wd_in),
      .i_wmask({256{1'b1}})
  );

endmodule

module fakeram_256x128 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [127:0] wd_in,
    output [127:0] rd_out
);

  rl_macro_model #(
      .ADDR_W(8),
      .WIDTH (128)
  ) u_model (
      .i_rclk (clk),
      .i_re   (ce_in && !we_in),
      .i_raddr(addr_in),
      .o_rdata(rd_out),
      .i_wclk (clk),
      .i_we   (ce_in && we_in),
      .i_waddr(addr_in),
      .i_wdata(wd_in),
      .i_wmask({128{1'b1}})
  );

endmodule

// Register file macro, one read and one masked write port

module fakeregfile_64x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  rl_macro_model #(
      .ADDR_W(6),
      .WIDTH (64)
  ) u_model (
      .i_rclk (rclk),
      .i_re   (ren_in),
      .i_raddr(raddr_in),
      .o_rdata(rdata_out),
      .i_wclk (wclk),
      .i_we   (wen_in),
      .i_waddr(waddr_in),
      .i_wdata(wdata_in),
      .i_wmask(wmask_in)
  );

endmodule
