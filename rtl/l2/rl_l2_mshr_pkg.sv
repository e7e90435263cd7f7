// Types shared by the L2 MSHR entry table, its read side and its fill storage
package rl_l2_mshr_pkg;

  import rl_pkg::*;

  localparam int unsigned SECTOR_IDX_W = $clog2(N_SECTOR);

  typedef logic [SECTOR_IDX_W-1:0] sector_idx_t;

  // Fixed for the life of an allocation
  typedef struct packed {
    logic [LADDR_W-1:0]  laddr;
    logic [L2_WAY_W-1:0] way;
    logic                window;
    logic [L2_GEN_W-1:0] gen;
  } mshr_line_t;

endpackage
