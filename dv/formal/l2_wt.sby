[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 48

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS --top rl_fv_l2_wt rl_pkg.sv rl_fifo.sv rl_l2_wt.sv rl_fv_l2_wt.sv
prep -top rl_fv_l2_wt
memory_map
opt_clean

[files]
../../rtl/rl_pkg.sv
../../rtl/common/rl_fifo.sv
../../rtl/l2/rl_l2_wt.sv
rl_fv_l2_wt.sv
