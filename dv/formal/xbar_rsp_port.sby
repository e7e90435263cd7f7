[tasks]
small
cover

[options]
small: mode prove
cover: mode cover
cover: depth 16

[engines]
small: abc pdr
cover: smtbmc yices

[script]
small: read_slang -DSYNTHESIS --top rl_fv_xbar_rsp_port -G DEPTH=3 -G AGE_LIMIT=3 rl_pkg.sv rl_fifo.sv rl_arb_rr_age.sv rl_xbar_rsp_port.sv rl_fv_xbar_rsp_port.sv
cover: read_slang -DSYNTHESIS --top rl_fv_xbar_rsp_port -G DEPTH=3 -G AGE_LIMIT=3 rl_pkg.sv rl_fifo.sv rl_arb_rr_age.sv rl_xbar_rsp_port.sv rl_fv_xbar_rsp_port.sv
prep -top rl_fv_xbar_rsp_port
memory_map
opt_clean

[files]
../../rtl/rl_pkg.sv
../../rtl/common/rl_fifo.sv
../../rtl/common/rl_arb_rr_age.sv
../../rtl/xbar/rl_xbar_rsp_port.sv
rl_fv_xbar_rsp_port.sv
