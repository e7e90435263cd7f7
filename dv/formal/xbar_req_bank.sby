[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS --top rl_fv_xbar_req_bank rl_pkg.sv rl_fifo.sv rl_arb_rr_age.sv rl_xbar_req_bank.sv rl_fv_xbar_req_bank.sv
prep -top rl_fv_xbar_req_bank
memory_map
opt_clean

[files]
../../rtl/rl_pkg.sv
../../rtl/common/rl_fifo.sv
../../rtl/common/rl_arb_rr_age.sv
../../rtl/xbar/rl_xbar_req_bank.sv
rl_fv_xbar_req_bank.sv
