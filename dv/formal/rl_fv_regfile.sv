// ASAP7 fake register file for proofs, with only its first eight rows, which
// hold the parking slots of three warps
module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned ROWS = 8;

  logic [63:0] mem_r[ROWS];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in[2:0]] <= (mem_r[waddr_in[2:0]] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Same filler as the flop array when no row is read
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in[2:0]];
    end else begin
      rdata_out <= {2{32'hDEAD_BEEF}};
    end
  end

  always_comb begin
    assert (!ren_in || (32'(raddr_in) < ROWS));
    assert (!wen_in || (32'(waddr_in) < ROWS));
  end

endmodule
