// Handshake rules of one AXI channel seen from its source: once valid is
// raised it stays high until ready, and the payload holds still meanwhile.
// Assertions only, so the synthesis build keeps no logic.
module rl_axi_check #(
    parameter int unsigned WIDTH = 1
) (
    // Read only by the assertions, which the synthesis build leaves out
    /* verilator lint_off UNUSEDSIGNAL */
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic             i_ready,
    input logic [WIDTH-1:0] i_payload
    /* verilator lint_on UNUSEDSIGNAL */
);

`ifndef SYNTHESIS
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_ready |=> i_valid)
  else $error("%m: valid dropped before ready");

  a_payload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !i_ready |=> $stable(
      i_payload
  ))
  else $error("%m: payload changed while valid waited for ready");
`endif

endmodule
