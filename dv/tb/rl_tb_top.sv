// Testbench wrapper of rl_top with cocotb port names and DRAM and host latency stages
module rl_tb_top
  import rl_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] mem_latency,
    input logic [9:0] host_latency,

    // Backpressure on the DRAM address and write data channels
    input logic [N_DRAM-1:0] ar_hold,
    input logic [N_DRAM-1:0] aw_hold,
    input logic [N_DRAM-1:0] w_hold,

    // Backpressure on the host address and write data channels
    input logic host_ar_hold,
    input logic host_aw_hold,
    input logic host_w_hold,

    // Compute unit 0
    input  logic                  cu0_req_valid,
    output logic                  cu0_req_ready,
    input  logic [    WARP_W-1:0] cu0_req_warp,
    input  logic [     TAG_W-1:0] cu0_req_tag,
    input  logic [           2:0] cu0_req_op,
    input  logic [           3:0] cu0_req_aop,
    input  logic                  cu0_req_asize,
    input  logic [           1:0] cu0_req_scope,
    input  logic [           1:0] cu0_req_sem,
    input  logic [   PADDR_W-1:0] cu0_req_addr,
    input  logic [  N_SECTOR-1:0] cu0_req_sectors,
    input  logic                  cu0_req_half,
    input  logic                  cu0_req_last,
    input  logic [BEAT_BYTES-1:0] cu0_req_be,
    input  logic [    BEAT_W-1:0] cu0_req_data,
    output logic                  cu0_rsp_valid,
    output logic [    WARP_W-1:0] cu0_rsp_warp,
    output logic [     TAG_W-1:0] cu0_rsp_tag,
    output logic                  cu0_rsp_half,
    output logic                  cu0_rsp_err,
    output logic                  cu0_rsp_last,
    output logic [    BEAT_W-1:0] cu0_rsp_data,

    // Compute unit 1
    input  logic                  cu1_req_valid,
    output logic                  cu1_req_ready,
    input  logic [    WARP_W-1:0] cu1_req_warp,
    input  logic [     TAG_W-1:0] cu1_req_tag,
    input  logic [           2:0] cu1_req_op,
    input  logic [           3:0] cu1_req_aop,
    input  logic                  cu1_req_asize,
    input  logic [           1:0] cu1_req_scope,
    input  logic [           1:0] cu1_req_sem,
    input  logic [   PADDR_W-1:0] cu1_req_addr,
    input  logic [  N_SECTOR-1:0] cu1_req_sectors,
    input  logic                  cu1_req_half,
    input  logic                  cu1_req_last,
    input  logic [BEAT_BYTES-1:0] cu1_req_be,
    input  logic [    BEAT_W-1:0] cu1_req_data,
    output logic                  cu1_rsp_valid,
    output logic [    WARP_W-1:0] cu1_rsp_warp,
    output logic [     TAG_W-1:0] cu1_rsp_tag,
    output logic                  cu1_rsp_half,
    output logic                  cu1_rsp_err,
    output logic                  cu1_rsp_last,
    output logic [    BEAT_W-1:0] cu1_rsp_data,

    // Compute unit 2
    input  logic                  cu2_req_valid,
    output logic                  cu2_req_ready,
    input  logic [    WARP_W-1:0] cu2_req_warp,
    input  logic [     TAG_W-1:0] cu2_req_tag,
    input  logic [           2:0] cu2_req_op,
    input  logic [           3:0] cu2_req_aop,
    input  logic                  cu2_req_asize,
    input  logic [           1:0] cu2_req_scope,
    input  logic [           1:0] cu2_req_sem,
    input  logic [   PADDR_W-1:0] cu2_req_addr,
    input  logic [  N_SECTOR-1:0] cu2_req_sectors,
    input  logic                  cu2_req_half,
    input  logic                  cu2_req_last,
    input  logic [BEAT_BYTES-1:0] cu2_req_be,
    input  logic [    BEAT_W-1:0] cu2_req_data,
    output logic                  cu2_rsp_valid,
    output logic [    WARP_W-1:0] cu2_rsp_warp,
    output logic [     TAG_W-1:0] cu2_rsp_tag,
    output logic                  cu2_rsp_half,
    output logic                  cu2_rsp_err,
    output logic                  cu2_rsp_last,
    output logic [    BEAT_W-1:0] cu2_rsp_data,

    // Compute unit 3
    input  logic                  cu3_req_valid,
    output logic                  cu3_req_ready,
    input  logic [    WARP_W-1:0] cu3_req_warp,
    input  logic [     TAG_W-1:0] cu3_req_tag,
    input  logic [           2:0] cu3_req_op,
    input  logic [           3:0] cu3_req_aop,
    input  logic                  cu3_req_asize,
    input  logic [           1:0] cu3_req_scope,
    input  logic [           1:0] cu3_req_sem,
    input  logic [   PADDR_W-1:0] cu3_req_addr,
    input  logic [  N_SECTOR-1:0] cu3_req_sectors,
    input  logic                  cu3_req_half,
    input  logic                  cu3_req_last,
    input  logic [BEAT_BYTES-1:0] cu3_req_be,
    input  logic [    BEAT_W-1:0] cu3_req_data,
    output logic                  cu3_rsp_valid,
    output logic [    WARP_W-1:0] cu3_rsp_warp,
    output logic [     TAG_W-1:0] cu3_rsp_tag,
    output logic                  cu3_rsp_half,
    output logic                  cu3_rsp_err,
    output logic                  cu3_rsp_last,
    output logic [    BEAT_W-1:0] cu3_rsp_data,

    // DRAM port 0
    output logic                  dram0_awvalid,
    input  logic                  dram0_awready,
    output logic [ DRAM_ID_W-1:0] dram0_awid,
    output logic [AXI_ADDR_W-1:0] dram0_awaddr,
    output logic [           7:0] dram0_awlen,
    output logic [           2:0] dram0_awsize,
    output logic [           1:0] dram0_awburst,
    output logic                  dram0_awlock,
    output logic [           3:0] dram0_awcache,
    output logic [           2:0] dram0_awprot,
    output logic [           3:0] dram0_awqos,
    output logic                  dram0_wvalid,
    input  logic                  dram0_wready,
    output logic [AXI_DATA_W-1:0] dram0_wdata,
    output logic [AXI_STRB_W-1:0] dram0_wstrb,
    output logic                  dram0_wlast,
    input  logic                  dram0_bvalid,
    output logic                  dram0_bready,
    input  logic [ DRAM_ID_W-1:0] dram0_bid,
    input  logic [           1:0] dram0_bresp,
    output logic                  dram0_arvalid,
    input  logic                  dram0_arready,
    output logic [ DRAM_ID_W-1:0] dram0_arid,
    output logic [AXI_ADDR_W-1:0] dram0_araddr,
    output logic [           7:0] dram0_arlen,
    output logic [           2:0] dram0_arsize,
    output logic [           1:0] dram0_arburst,
    output logic                  dram0_arlock,
    output logic [           3:0] dram0_arcache,
    output logic [           2:0] dram0_arprot,
    output logic [           3:0] dram0_arqos,
    input  logic                  dram0_rvalid,
    output logic                  dram0_rready,
    input  logic [ DRAM_ID_W-1:0] dram0_rid,
    input  logic [AXI_DATA_W-1:0] dram0_rdata,
    input  logic [           1:0] dram0_rresp,
    input  logic                  dram0_rlast,

    // DRAM port 1
    output logic                  dram1_awvalid,
    input  logic                  dram1_awready,
    output logic [ DRAM_ID_W-1:0] dram1_awid,
    output logic [AXI_ADDR_W-1:0] dram1_awaddr,
    output logic [           7:0] dram1_awlen,
    output logic [           2:0] dram1_awsize,
    output logic [           1:0] dram1_awburst,
    output logic                  dram1_awlock,
    output logic [           3:0] dram1_awcache,
    output logic [           2:0] dram1_awprot,
    output logic [           3:0] dram1_awqos,
    output logic                  dram1_wvalid,
    input  logic                  dram1_wready,
    output logic [AXI_DATA_W-1:0] dram1_wdata,
    output logic [AXI_STRB_W-1:0] dram1_wstrb,
    output logic                  dram1_wlast,
    input  logic                  dram1_bvalid,
    output logic                  dram1_bready,
    input  logic [ DRAM_ID_W-1:0] dram1_bid,
    input  logic [           1:0] dram1_bresp,
    output logic                  dram1_arvalid,
    input  logic                  dram1_arready,
    output logic [ DRAM_ID_W-1:0] dram1_arid,
    output logic [AXI_ADDR_W-1:0] dram1_araddr,
    output logic [           7:0] dram1_arlen,
    output logic [           2:0] dram1_arsize,
    output logic [           1:0] dram1_arburst,
    output logic                  dram1_arlock,
    output logic [           3:0] dram1_arcache,
    output logic [           2:0] dram1_arprot,
    output logic [           3:0] dram1_arqos,
    input  logic                  dram1_rvalid,
    output logic                  dram1_rready,
    input  logic [ DRAM_ID_W-1:0] dram1_rid,
    input  logic [AXI_DATA_W-1:0] dram1_rdata,
    input  logic [           1:0] dram1_rresp,
    input  logic                  dram1_rlast,

    // Host port
    output logic                  host_awvalid,
    input  logic                  host_awready,
    output logic [ HOST_ID_W-1:0] host_awid,
    output logic [AXI_ADDR_W-1:0] host_awaddr,
    output logic [           7:0] host_awlen,
    output logic [           2:0] host_awsize,
    output logic [           1:0] host_awburst,
    output logic                  host_awlock,
    output logic [           3:0] host_awcache,
    output logic [           2:0] host_awprot,
    output logic [           3:0] host_awqos,
    output logic                  host_wvalid,
    input  logic                  host_wready,
    output logic [AXI_DATA_W-1:0] host_wdata,
    output logic [AXI_STRB_W-1:0] host_wstrb,
    output logic                  host_wlast,
    input  logic                  host_bvalid,
    output logic                  host_bready,
    input  logic [ HOST_ID_W-1:0] host_bid,
    input  logic [           1:0] host_bresp,
    output logic                  host_arvalid,
    input  logic                  host_arready,
    output logic [ HOST_ID_W-1:0] host_arid,
    output logic [AXI_ADDR_W-1:0] host_araddr,
    output logic [           7:0] host_arlen,
    output logic [           2:0] host_arsize,
    output logic [           1:0] host_arburst,
    output logic                  host_arlock,
    output logic [           3:0] host_arcache,
    output logic [           2:0] host_arprot,
    output logic [           3:0] host_arqos,
    input  logic                  host_rvalid,
    output logic                  host_rready,
    input  logic [ HOST_ID_W-1:0] host_rid,
    input  logic [AXI_DATA_W-1:0] host_rdata,
    input  logic [           1:0] host_rresp,
    input  logic                  host_rlast,

    // APB
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    output logic irq
);

  // Compute-unit ports
  logic [N_CU-1:0]                 cu_req_valid;
  logic [N_CU-1:0]                 cu_req_ready;
  logic [N_CU-1:0][    WARP_W-1:0] cu_req_warp;
  logic [N_CU-1:0][     TAG_W-1:0] cu_req_tag;
  logic [N_CU-1:0][           2:0] cu_req_op;
  logic [N_CU-1:0][           3:0] cu_req_aop;
  logic [N_CU-1:0]                 cu_req_asize;
  logic [N_CU-1:0][           1:0] cu_req_scope;
  logic [N_CU-1:0][           1:0] cu_req_sem;
  logic [N_CU-1:0][   PADDR_W-1:0] cu_req_addr;
  logic [N_CU-1:0][  N_SECTOR-1:0] cu_req_sectors;
  logic [N_CU-1:0]                 cu_req_half;
  logic [N_CU-1:0]                 cu_req_last;
  logic [N_CU-1:0][BEAT_BYTES-1:0] cu_req_be;
  logic [N_CU-1:0][    BEAT_W-1:0] cu_req_data;
  logic [N_CU-1:0]                 cu_rsp_valid;
  logic [N_CU-1:0][    WARP_W-1:0] cu_rsp_warp;
  logic [N_CU-1:0][     TAG_W-1:0] cu_rsp_tag;
  logic [N_CU-1:0]                 cu_rsp_half;
  logic [N_CU-1:0]                 cu_rsp_err;
  logic [N_CU-1:0]                 cu_rsp_last;
  logic [N_CU-1:0][    BEAT_W-1:0] cu_rsp_data;

  assign cu_req_valid[0]   = cu0_req_valid;
  assign cu0_req_ready     = cu_req_ready[0];
  assign cu_req_warp[0]    = cu0_req_warp;
  assign cu_req_tag[0]     = cu0_req_tag;
  assign cu_req_op[0]      = cu0_req_op;
  assign cu_req_aop[0]     = cu0_req_aop;
  assign cu_req_asize[0]   = cu0_req_asize;
  assign cu_req_scope[0]   = cu0_req_scope;
  assign cu_req_sem[0]     = cu0_req_sem;
  assign cu_req_addr[0]    = cu0_req_addr;
  assign cu_req_sectors[0] = cu0_req_sectors;
  assign cu_req_half[0]    = cu0_req_half;
  assign cu_req_last[0]    = cu0_req_last;
  assign cu_req_be[0]      = cu0_req_be;
  assign cu_req_data[0]    = cu0_req_data;
  assign cu0_rsp_valid     = cu_rsp_valid[0];
  assign cu0_rsp_warp      = cu_rsp_warp[0];
  assign cu0_rsp_tag       = cu_rsp_tag[0];
  assign cu0_rsp_half      = cu_rsp_half[0];
  assign cu0_rsp_err       = cu_rsp_err[0];
  assign cu0_rsp_last      = cu_rsp_last[0];
  assign cu0_rsp_data      = cu_rsp_data[0];

  assign cu_req_valid[1]   = cu1_req_valid;
  assign cu1_req_ready     = cu_req_ready[1];
  assign cu_req_warp[1]    = cu1_req_warp;
  assign cu_req_tag[1]     = cu1_req_tag;
  assign cu_req_op[1]      = cu1_req_op;
  assign cu_req_aop[1]     = cu1_req_aop;
  assign cu_req_asize[1]   = cu1_req_asize;
  assign cu_req_scope[1]   = cu1_req_scope;
  assign cu_req_sem[1]     = cu1_req_sem;
  assign cu_req_addr[1]    = cu1_req_addr;
  assign cu_req_sectors[1] = cu1_req_sectors;
  assign cu_req_half[1]    = cu1_req_half;
  assign cu_req_last[1]    = cu1_req_last;
  assign cu_req_be[1]      = cu1_req_be;
  assign cu_req_data[1]    = cu1_req_data;
  assign cu1_rsp_valid     = cu_rsp_valid[1];
  assign cu1_rsp_warp      = cu_rsp_warp[1];
  assign cu1_rsp_tag       = cu_rsp_tag[1];
  assign cu1_rsp_half      = cu_rsp_half[1];
  assign cu1_rsp_err       = cu_rsp_err[1];
  assign cu1_rsp_last      = cu_rsp_last[1];
  assign cu1_rsp_data      = cu_rsp_data[1];

  assign cu_req_valid[2]   = cu2_req_valid;
  assign cu2_req_ready     = cu_req_ready[2];
  assign cu_req_warp[2]    = cu2_req_warp;
  assign cu_req_tag[2]     = cu2_req_tag;
  assign cu_req_op[2]      = cu2_req_op;
  assign cu_req_aop[2]     = cu2_req_aop;
  assign cu_req_asize[2]   = cu2_req_asize;
  assign cu_req_scope[2]   = cu2_req_scope;
  assign cu_req_sem[2]     = cu2_req_sem;
  assign cu_req_addr[2]    = cu2_req_addr;
  assign cu_req_sectors[2] = cu2_req_sectors;
  assign cu_req_half[2]    = cu2_req_half;
  assign cu_req_last[2]    = cu2_req_last;
  assign cu_req_be[2]      = cu2_req_be;
  assign cu_req_data[2]    = cu2_req_data;
  assign cu2_rsp_valid     = cu_rsp_valid[2];
  assign cu2_rsp_warp      = cu_rsp_warp[2];
  assign cu2_rsp_tag       = cu_rsp_tag[2];
  assign cu2_rsp_half      = cu_rsp_half[2];
  assign cu2_rsp_err       = cu_rsp_err[2];
  assign cu2_rsp_last      = cu_rsp_last[2];
  assign cu2_rsp_data      = cu_rsp_data[2];

  assign cu_req_valid[3]   = cu3_req_valid;
  assign cu3_req_ready     = cu_req_ready[3];
  assign cu_req_warp[3]    = cu3_req_warp;
  assign cu_req_tag[3]     = cu3_req_tag;
  assign cu_req_op[3]      = cu3_req_op;
  assign cu_req_aop[3]     = cu3_req_aop;
  assign cu_req_asize[3]   = cu3_req_asize;
  assign cu_req_scope[3]   = cu3_req_scope;
  assign cu_req_sem[3]     = cu3_req_sem;
  assign cu_req_addr[3]    = cu3_req_addr;
  assign cu_req_sectors[3] = cu3_req_sectors;
  assign cu_req_half[3]    = cu3_req_half;
  assign cu_req_last[3]    = cu3_req_last;
  assign cu_req_be[3]      = cu3_req_be;
  assign cu_req_data[3]    = cu3_req_data;
  assign cu3_rsp_valid     = cu_rsp_valid[3];
  assign cu3_rsp_warp      = cu_rsp_warp[3];
  assign cu3_rsp_tag       = cu_rsp_tag[3];
  assign cu3_rsp_half      = cu_rsp_half[3];
  assign cu3_rsp_err       = cu_rsp_err[3];
  assign cu3_rsp_last      = cu_rsp_last[3];
  assign cu3_rsp_data      = cu_rsp_data[3];

  // DRAM ports, block side
  logic [N_DRAM-1:0]                 dram_awvalid;
  logic [N_DRAM-1:0]                 dram_awready;
  logic [N_DRAM-1:0][ DRAM_ID_W-1:0] dram_awid;
  logic [N_DRAM-1:0][AXI_ADDR_W-1:0] dram_awaddr;
  logic [N_DRAM-1:0][           7:0] dram_awlen;
  logic [N_DRAM-1:0][           2:0] dram_awsize;
  logic [N_DRAM-1:0][           1:0] dram_awburst;
  logic [N_DRAM-1:0]                 dram_awlock;
  logic [N_DRAM-1:0][           3:0] dram_awcache;
  logic [N_DRAM-1:0][           2:0] dram_awprot;
  logic [N_DRAM-1:0][           3:0] dram_awqos;
  logic [N_DRAM-1:0]                 dram_wvalid;
  logic [N_DRAM-1:0]                 dram_wready;
  logic [N_DRAM-1:0][AXI_DATA_W-1:0] dram_wdata;
  logic [N_DRAM-1:0][AXI_STRB_W-1:0] dram_wstrb;
  logic [N_DRAM-1:0]                 dram_wlast;
  logic [N_DRAM-1:0]                 dram_bvalid;
  logic [N_DRAM-1:0]                 dram_bready;
  logic [N_DRAM-1:0][ DRAM_ID_W-1:0] dram_bid;
  logic [N_DRAM-1:0][           1:0] dram_bresp;
  logic [N_DRAM-1:0]                 dram_arvalid;
  logic [N_DRAM-1:0]                 dram_arready;
  logic [N_DRAM-1:0][ DRAM_ID_W-1:0] dram_arid;
  logic [N_DRAM-1:0][AXI_ADDR_W-1:0] dram_araddr;
  logic [N_DRAM-1:0][           7:0] dram_arlen;
  logic [N_DRAM-1:0][           2:0] dram_arsize;
  logic [N_DRAM-1:0][           1:0] dram_arburst;
  logic [N_DRAM-1:0]                 dram_arlock;
  logic [N_DRAM-1:0][           3:0] dram_arcache;
  logic [N_DRAM-1:0][           2:0] dram_arprot;
  logic [N_DRAM-1:0][           3:0] dram_arqos;
  logic [N_DRAM-1:0]                 dram_rvalid;
  logic [N_DRAM-1:0]                 dram_rready;
  logic [N_DRAM-1:0][ DRAM_ID_W-1:0] dram_rid;
  logic [N_DRAM-1:0][AXI_DATA_W-1:0] dram_rdata;
  logic [N_DRAM-1:0][           1:0] dram_rresp;
  logic [N_DRAM-1:0]                 dram_rlast;

  // DRAM ports, memory side of the latency stages
  logic [N_DRAM-1:0]                 memory_awvalid;
  logic [N_DRAM-1:0]                 memory_awready;
  logic [N_DRAM-1:0][ DRAM_ID_W-1:0] memory_awid;
  logic [N_DRAM-1:0][AXI_ADDR_W-1:0] memory_awaddr;
  logic [N_DRAM-1:0][           7:0] memory_awlen;
  logic [N_DRAM-1:0][           2:0] memory_awsize;
  logic [N_DRAM-1:0][           1:0] memory_awburst;
  logic [N_DRAM-1:0]                 memory_awlock;
  logic [N_DRAM-1:0][           3:0] memory_awcache;
  logic [N_DRAM-1:0][           2:0] memory_awprot;
  logic [N_DRAM-1:0][           3:0] memory_awqos;
  logic [N_DRAM-1:0]                 memory_wvalid;
  logic [N_DRAM-1:0]                 memory_wready;
  logic [N_DRAM-1:0][AXI_DATA_W-1:0] memory_wdata;
  logic [N_DRAM-1:0][AXI_STRB_W-1:0] memory_wstrb;
  logic [N_DRAM-1:0]                 memory_wlast;
  logic [N_DRAM-1:0]                 memory_arvalid;
  logic [N_DRAM-1:0]                 memory_arready;
  logic [N_DRAM-1:0][ DRAM_ID_W-1:0] memory_arid;
  logic [N_DRAM-1:0][AXI_ADDR_W-1:0] memory_araddr;
  logic [N_DRAM-1:0][           7:0] memory_arlen;
  logic [N_DRAM-1:0][           2:0] memory_arsize;
  logic [N_DRAM-1:0][           1:0] memory_arburst;
  logic [N_DRAM-1:0]                 memory_arlock;
  logic [N_DRAM-1:0][           3:0] memory_arcache;
  logic [N_DRAM-1:0][           2:0] memory_arprot;
  logic [N_DRAM-1:0][           3:0] memory_arqos;

  assign dram0_awvalid     = memory_awvalid[0];
  assign memory_awready[0] = dram0_awready;
  assign dram0_awid        = memory_awid[0];
  assign dram0_awaddr      = memory_awaddr[0];
  assign dram0_awlen       = memory_awlen[0];
  assign dram0_awsize      = memory_awsize[0];
  assign dram0_awburst     = memory_awburst[0];
  assign dram0_awlock      = memory_awlock[0];
  assign dram0_awcache     = memory_awcache[0];
  assign dram0_awprot      = memory_awprot[0];
  assign dram0_awqos       = memory_awqos[0];
  assign dram0_wvalid      = memory_wvalid[0];
  assign memory_wready[0]  = dram0_wready;
  assign dram0_wdata       = memory_wdata[0];
  assign dram0_wstrb       = memory_wstrb[0];
  assign dram0_wlast       = memory_wlast[0];
  assign dram_bvalid[0]    = dram0_bvalid;
  assign dram0_bready      = dram_bready[0];
  assign dram_bid[0]       = dram0_bid;
  assign dram_bresp[0]     = dram0_bresp;
  assign dram0_arvalid     = memory_arvalid[0];
  assign memory_arready[0] = dram0_arready;
  assign dram0_arid        = memory_arid[0];
  assign dram0_araddr      = memory_araddr[0];
  assign dram0_arlen       = memory_arlen[0];
  assign dram0_arsize      = memory_arsize[0];
  assign dram0_arburst     = memory_arburst[0];
  assign dram0_arlock      = memory_arlock[0];
  assign dram0_arcache     = memory_arcache[0];
  assign dram0_arprot      = memory_arprot[0];
  assign dram0_arqos       = memory_arqos[0];
  assign dram_rvalid[0]    = dram0_rvalid;
  assign dram0_rready      = dram_rready[0];
  assign dram_rid[0]       = dram0_rid;
  assign dram_rdata[0]     = dram0_rdata;
  assign dram_rresp[0]     = dram0_rresp;
  assign dram_rlast[0]     = dram0_rlast;

  assign dram1_awvalid     = memory_awvalid[1];
  assign memory_awready[1] = dram1_awready;
  assign dram1_awid        = memory_awid[1];
  assign dram1_awaddr      = memory_awaddr[1];
  assign dram1_awlen       = memory_awlen[1];
  assign dram1_awsize      = memory_awsize[1];
  assign dram1_awburst     = memory_awburst[1];
  assign dram1_awlock      = memory_awlock[1];
  assign dram1_awcache     = memory_awcache[1];
  assign dram1_awprot      = memory_awprot[1];
  assign dram1_awqos       = memory_awqos[1];
  assign dram1_wvalid      = memory_wvalid[1];
  assign memory_wready[1]  = dram1_wready;
  assign dram1_wdata       = memory_wdata[1];
  assign dram1_wstrb       = memory_wstrb[1];
  assign dram1_wlast       = memory_wlast[1];
  assign dram_bvalid[1]    = dram1_bvalid;
  assign dram1_bready      = dram_bready[1];
  assign dram_bid[1]       = dram1_bid;
  assign dram_bresp[1]     = dram1_bresp;
  assign dram1_arvalid     = memory_arvalid[1];
  assign memory_arready[1] = dram1_arready;
  assign dram1_arid        = memory_arid[1];
  assign dram1_araddr      = memory_araddr[1];
  assign dram1_arlen       = memory_arlen[1];
  assign dram1_arsize      = memory_arsize[1];
  assign dram1_arburst     = memory_arburst[1];
  assign dram1_arlock      = memory_arlock[1];
  assign dram1_arcache     = memory_arcache[1];
  assign dram1_arprot      = memory_arprot[1];
  assign dram1_arqos       = memory_arqos[1];
  assign dram_rvalid[1]    = dram1_rvalid;
  assign dram1_rready      = dram_rready[1];
  assign dram_rid[1]       = dram1_rid;
  assign dram_rdata[1]     = dram1_rdata;
  assign dram_rresp[1]     = dram1_rresp;
  assign dram_rlast[1]     = dram1_rlast;

  // Latency stages
  localparam int AX_W = DRAM_ID_W + AXI_ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4;
  localparam int W_W = AXI_DATA_W + AXI_STRB_W + 1;
  localparam int AX_DEPTH = 128;
  localparam int W_DEPTH = 64;

  logic [N_DRAM-1:0][AX_W-1:0] aw_in;
  logic [N_DRAM-1:0][AX_W-1:0] aw_out;
  logic [N_DRAM-1:0][AX_W-1:0] ar_in;
  logic [N_DRAM-1:0][AX_W-1:0] ar_out;
  logic [N_DRAM-1:0][ W_W-1:0] w_in;
  logic [N_DRAM-1:0][ W_W-1:0] w_out;

  for (genvar port = 0; port < N_DRAM; port++) begin : g_port
    assign aw_in[port] = {
      dram_awid[port],
      dram_awaddr[port],
      dram_awlen[port],
      dram_awsize[port],
      dram_awburst[port],
      dram_awlock[port],
      dram_awcache[port],
      dram_awprot[port],
      dram_awqos[port]
    };
    assign {
      memory_awid[port],
      memory_awaddr[port],
      memory_awlen[port],
      memory_awsize[port],
      memory_awburst[port],
      memory_awlock[port],
      memory_awcache[port],
      memory_awprot[port],
      memory_awqos[port]
    } = aw_out[port];

    assign ar_in[port] = {
      dram_arid[port],
      dram_araddr[port],
      dram_arlen[port],
      dram_arsize[port],
      dram_arburst[port],
      dram_arlock[port],
      dram_arcache[port],
      dram_arprot[port],
      dram_arqos[port]
    };
    assign {
      memory_arid[port],
      memory_araddr[port],
      memory_arlen[port],
      memory_arsize[port],
      memory_arburst[port],
      memory_arlock[port],
      memory_arcache[port],
      memory_arprot[port],
      memory_arqos[port]
    } = ar_out[port];

    assign w_in[port] = {dram_wdata[port], dram_wstrb[port], dram_wlast[port]};
    assign {memory_wdata[port], memory_wstrb[port], memory_wlast[port]} = w_out[port];

    rl_axi_delay #(
        .PAYLOAD_W(AX_W),
        .DEPTH    (AX_DEPTH)
    ) u_aw_delay (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_latency(mem_latency),
        .i_hold   (aw_hold[port]),
        .i_valid  (dram_awvalid[port]),
        .o_ready  (dram_awready[port]),
        .i_payload(aw_in[port]),
        .o_valid  (memory_awvalid[port]),
        .i_ready  (memory_awready[port]),
        .o_payload(aw_out[port])
    );

    // Write data is queued without delay so the block can hand over a whole
    // write-back while its address waits in the stage above.
    rl_axi_delay #(
        .PAYLOAD_W(W_W),
        .DEPTH    (W_DEPTH)
    ) u_w_queue (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_latency('0),
        .i_hold   (w_hold[port]),
        .i_valid  (dram_wvalid[port]),
        .o_ready  (dram_wready[port]),
        .i_payload(w_in[port]),
        .o_valid  (memory_wvalid[port]),
        .i_ready  (memory_wready[port]),
        .o_payload(w_out[port])
    );

    rl_axi_delay #(
        .PAYLOAD_W(AX_W),
        .DEPTH    (AX_DEPTH)
    ) u_ar_delay (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_latency(mem_latency),
        .i_hold   (ar_hold[port]),
        .i_valid  (dram_arvalid[port]),
        .o_ready  (dram_arready[port]),
        .i_payload(ar_in[port]),
        .o_valid  (memory_arvalid[port]),
        .i_ready  (memory_arready[port]),
        .o_payload(ar_out[port])
    );
  end

  // Host port, block side of the latency stages
  logic                  block_host_awvalid;
  logic                  block_host_awready;
  logic [ HOST_ID_W-1:0] block_host_awid;
  logic [AXI_ADDR_W-1:0] block_host_awaddr;
  logic [           7:0] block_host_awlen;
  logic [           2:0] block_host_awsize;
  logic [           1:0] block_host_awburst;
  logic                  block_host_awlock;
  logic [           3:0] block_host_awcache;
  logic [           2:0] block_host_awprot;
  logic [           3:0] block_host_awqos;
  logic                  block_host_wvalid;
  logic                  block_host_wready;
  logic [AXI_DATA_W-1:0] block_host_wdata;
  logic [AXI_STRB_W-1:0] block_host_wstrb;
  logic                  block_host_wlast;
  logic                  block_host_arvalid;
  logic                  block_host_arready;
  logic [ HOST_ID_W-1:0] block_host_arid;
  logic [AXI_ADDR_W-1:0] block_host_araddr;
  logic [           7:0] block_host_arlen;
  logic [           2:0] block_host_arsize;
  logic [           1:0] block_host_arburst;
  logic                  block_host_arlock;
  logic [           3:0] block_host_arcache;
  logic [           2:0] block_host_arprot;
  logic [           3:0] block_host_arqos;

  // Host latency stages
  localparam int HOST_AX_W = HOST_ID_W + AXI_ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4;

  logic [HOST_AX_W-1:0] host_aw_in;
  logic [HOST_AX_W-1:0] host_aw_out;
  logic [HOST_AX_W-1:0] host_ar_in;
  logic [HOST_AX_W-1:0] host_ar_out;
  logic [      W_W-1:0] host_w_in;
  logic [      W_W-1:0] host_w_out;

  assign host_aw_in = {
    block_host_awid,
    block_host_awaddr,
    block_host_awlen,
    block_host_awsize,
    block_host_awburst,
    block_host_awlock,
    block_host_awcache,
    block_host_awprot,
    block_host_awqos
  };
  assign {
    host_awid,
    host_awaddr,
    host_awlen,
    host_awsize,
    host_awburst,
    host_awlock,
    host_awcache,
    host_awprot,
    host_awqos
  } = host_aw_out;

  assign host_ar_in = {
    block_host_arid,
    block_host_araddr,
    block_host_arlen,
    block_host_arsize,
    block_host_arburst,
    block_host_arlock,
    block_host_arcache,
    block_host_arprot,
    block_host_arqos
  };
  assign {
    host_arid,
    host_araddr,
    host_arlen,
    host_arsize,
    host_arburst,
    host_arlock,
    host_arcache,
    host_arprot,
    host_arqos
  } = host_ar_out;

  assign host_w_in = {block_host_wdata, block_host_wstrb, block_host_wlast};
  assign {host_wdata, host_wstrb, host_wlast} = host_w_out;

  rl_axi_delay #(
      .PAYLOAD_W(HOST_AX_W),
      .DEPTH    (AX_DEPTH),
      .LATENCY_W($bits(host_latency))
  ) u_host_aw_delay (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_latency(host_latency),
      .i_hold   (host_aw_hold),
      .i_valid  (block_host_awvalid),
      .o_ready  (block_host_awready),
      .i_payload(host_aw_in),
      .o_valid  (host_awvalid),
      .i_ready  (host_awready),
      .o_payload(host_aw_out)
  );

  rl_axi_delay #(
      .PAYLOAD_W(W_W),
      .DEPTH    (W_DEPTH)
  ) u_host_w_queue (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_latency('0),
      .i_hold   (host_w_hold),
      .i_valid  (block_host_wvalid),
      .o_ready  (block_host_wready),
      .i_payload(host_w_in),
      .o_valid  (host_wvalid),
      .i_ready  (host_wready),
      .o_payload(host_w_out)
  );

  rl_axi_delay #(
      .PAYLOAD_W(HOST_AX_W),
      .DEPTH    (AX_DEPTH),
      .LATENCY_W($bits(host_latency))
  ) u_host_ar_delay (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_latency(host_latency),
      .i_hold   (host_ar_hold),
      .i_valid  (block_host_arvalid),
      .o_ready  (block_host_arready),
      .i_payload(host_ar_in),
      .o_valid  (host_arvalid),
      .i_ready  (host_arready),
      .o_payload(host_ar_out)
  );

  // Block under test
  rl_top u_top (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_cu_req_valid(cu_req_valid),
      .o_cu_req_ready(cu_req_ready),
      .i_cu_req_warp(cu_req_warp),
      .i_cu_req_tag(cu_req_tag),
      .i_cu_req_op(cu_req_op),
      .i_cu_req_aop(cu_req_aop),
      .i_cu_req_asize(cu_req_asize),
      .i_cu_req_scope(cu_req_scope),
      .i_cu_req_sem(cu_req_sem),
      .i_cu_req_addr(cu_req_addr),
      .i_cu_req_sectors(cu_req_sectors),
      .i_cu_req_half(cu_req_half),
      .i_cu_req_last(cu_req_last),
      .i_cu_req_be(cu_req_be),
      .i_cu_req_data(cu_req_data),
      .o_cu_rsp_valid(cu_rsp_valid),
      .o_cu_rsp_warp(cu_rsp_warp),
      .o_cu_rsp_tag(cu_rsp_tag),
      .o_cu_rsp_half(cu_rsp_half),
      .o_cu_rsp_err(cu_rsp_err),
      .o_cu_rsp_last(cu_rsp_last),
      .o_cu_rsp_data(cu_rsp_data),
      .o_dram_awvalid(dram_awvalid),
      .i_dram_awready(dram_awready),
      .o_dram_awid(dram_awid),
      .o_dram_awaddr(dram_awaddr),
      .o_dram_awlen(dram_awlen),
      .o_dram_awsize(dram_awsize),
      .o_dram_awburst(dram_awburst),
      .o_dram_awlock(dram_awlock),
      .o_dram_awcache(dram_awcache),
      .o_dram_awprot(dram_awprot),
      .o_dram_awqos(dram_awqos),
      .o_dram_wvalid(dram_wvalid),
      .i_dram_wready(dram_wready),
      .o_dram_wdata(dram_wdata),
      .o_dram_wstrb(dram_wstrb),
      .o_dram_wlast(dram_wlast),
      .i_dram_bvalid(dram_bvalid),
      .o_dram_bready(dram_bready),
      .i_dram_bid(dram_bid),
      .i_dram_bresp(dram_bresp),
      .o_dram_arvalid(dram_arvalid),
      .i_dram_arready(dram_arready),
      .o_dram_arid(dram_arid),
      .o_dram_araddr(dram_araddr),
      .o_dram_arlen(dram_arlen),
      .o_dram_arsize(dram_arsize),
      .o_dram_arburst(dram_arburst),
      .o_dram_arlock(dram_arlock),
      .o_dram_arcache(dram_arcache),
      .o_dram_arprot(dram_arprot),
      .o_dram_arqos(dram_arqos),
      .i_dram_rvalid(dram_rvalid),
      .o_dram_rready(dram_rready),
      .i_dram_rid(dram_rid),
      .i_dram_rdata(dram_rdata),
      .i_dram_rresp(dram_rresp),
      .i_dram_rlast(dram_rlast),
      .o_host_awvalid(block_host_awvalid),
      .i_host_awready(block_host_awready),
      .o_host_awid(block_host_awid),
      .o_host_awaddr(block_host_awaddr),
      .o_host_awlen(block_host_awlen),
      .o_host_awsize(block_host_awsize),
      .o_host_awburst(block_host_awburst),
      .o_host_awlock(block_host_awlock),
      .o_host_awcache(block_host_awcache),
      .o_host_awprot(block_host_awprot),
      .o_host_awqos(block_host_awqos),
      .o_host_wvalid(block_host_wvalid),
      .i_host_wready(block_host_wready),
      .o_host_wdata(block_host_wdata),
      .o_host_wstrb(block_host_wstrb),
      .o_host_wlast(block_host_wlast),
      .i_host_bvalid(host_bvalid),
      .o_host_bready(host_bready),
      .i_host_bid(host_bid),
      .i_host_bresp(host_bresp),
      .o_host_arvalid(block_host_arvalid),
      .i_host_arready(block_host_arready),
      .o_host_arid(block_host_arid),
      .o_host_araddr(block_host_araddr),
      .o_host_arlen(block_host_arlen),
      .o_host_arsize(block_host_arsize),
      .o_host_arburst(block_host_arburst),
      .o_host_arlock(block_host_arlock),
      .o_host_arcache(block_host_arcache),
      .o_host_arprot(block_host_arprot),
      .o_host_arqos(block_host_arqos),
      .i_host_rvalid(host_rvalid),
      .o_host_rready(host_rready),
      .i_host_rid(host_rid),
      .i_host_rdata(host_rdata),
      .i_host_rresp(host_rresp),
      .i_host_rlast(host_rlast),
      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(apb_pwdata),
      .i_apb_pstrb(apb_pstrb),
      .i_apb_pprot(apb_pprot),
      .o_apb_prdata(apb_prdata),
      .o_apb_pready(apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_irq(irq)
  );

  // Assertions
  localparam int CU_BEAT_W = WARP_W + TAG_W + 3 + 4 + 1 + 2 + 2 + PADDR_W + N_SECTOR + 1 + 1 +
      BEAT_BYTES + BEAT_W;

  // Generate-local nets are avoided here because Verilator mixed them up
  // between iterations inside these assertions.
  logic [N_CU-1:0]                cu_stalled;
  logic [N_CU-1:0][CU_BEAT_W-1:0] cu_beat;

  for (genvar cu = 0; cu < N_CU; cu++) begin : g_cu_check
    assign cu_stalled[cu] = cu_req_valid[cu] && !cu_req_ready[cu];
    assign cu_beat[cu] = {
      cu_req_warp[cu],
      cu_req_tag[cu],
      cu_req_op[cu],
      cu_req_aop[cu],
      cu_req_asize[cu],
      cu_req_scope[cu],
      cu_req_sem[cu],
      cu_req_addr[cu],
      cu_req_sectors[cu],
      cu_req_half[cu],
      cu_req_last[cu],
      cu_req_be[cu],
      cu_req_data[cu]
    };

    a_cu_req_held :
    assert property (@(posedge clk) disable iff (!rst_n) cu_stalled[cu] |=> cu_req_valid[cu])
    else $error("rl_tb_top: CU %0d dropped a request beat before it was accepted", cu);

    a_cu_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n) cu_stalled[cu] |=> $stable(cu_beat[cu]))
    else $error("rl_tb_top: CU %0d changed a request beat before it was accepted", cu);
  end

  logic [N_CU+2*N_DRAM-1:0] reset_readies;

  assign reset_readies = {cu_req_ready, dram_rready, dram_bready};

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> reset_readies == '0)
  else $error("rl_tb_top: a CU or DRAM ready output is high during reset");

  logic [2:0] host_valids;

  assign host_valids = {block_host_arvalid, block_host_awvalid, block_host_wvalid};

  a_host_valids_low_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> host_valids == '0)
  else $error("rl_tb_top: a host port valid output is high during reset");

endmodule
