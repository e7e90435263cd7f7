[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_l1_mshr rl_pkg.sv rl_ram_1r1w.sv rl_l1_mshr.sv rl_l1_fill.sv rl_fv_l1_mshr.sv
prep -top rl_fv_l1_mshr
memory_map
opt_clean

[files]
../../rtl/rl_pkg.sv
../../rtl/common/rl_ram_1r1w.sv
../../rtl/l1/rl_l1_mshr.sv
../../rtl/l1/rl_l1_fill.sv
rl_fv_l1_mshr.sv
