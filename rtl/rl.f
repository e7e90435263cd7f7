rtl/rl_pkg.sv
rtl/common/rl_fifo.sv
rtl/common/rl_arb_rr_age.sv
rtl/common/rl_ram_sp.sv
rtl/common/rl_ram_1r1w.sv
rtl/xbar/rl_xbar_req_bank.sv
rtl/xbar/rl_xbar_rsp_port.sv
rtl/xbar/rl_xbar.sv
