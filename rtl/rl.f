rtl/rl_pkg.sv
rtl/common/rl_fifo.sv
rtl/common/rl_arb_rr_age.sv
rtl/common/rl_ram_sp.sv
rtl/common/rl_ram_1r1w.sv
