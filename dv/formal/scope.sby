[tasks]
safety
bound
cover
fair

[options]
safety: mode prove
fair: mode prove
bound: mode bmc
bound: depth 32
cover: mode cover
cover: depth 16

[engines]
safety: abc pdr
fair: abc pdr
bound: abc bmc3
cover: smtbmc yices

[script]
safety: read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_scope -G CHECK_BOUND=0 rl_pkg.sv rl_ram_1r1w.sv rl_scope_order.sv rl_scope_park.sv rl_scope.sv rl_fv_scope.sv
bound: read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_scope -G STALL=1 -G BOUND=11 rl_pkg.sv rl_ram_1r1w.sv rl_scope_order.sv rl_scope_park.sv rl_scope.sv rl_fv_scope.sv
fair: read_slang -DSYNTHESIS -DRL_FORMAL -DRL_FORMAL_FAIR --top rl_fv_scope -G CHECK_BOUND=0 -G CHECK_FAIR=1 rl_pkg.sv rl_fv_regfile.sv rl_ram_1r1w.sv rl_scope_order.sv rl_scope_park.sv rl_scope.sv rl_fv_scope.sv
cover: read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_scope -G STALL=1 -G BOUND=11 rl_pkg.sv rl_ram_1r1w.sv rl_scope_order.sv rl_scope_park.sv rl_scope.sv rl_fv_scope.sv
prep -top rl_fv_scope
memory_map
opt_clean

[files]
../../rtl/rl_pkg.sv
../../rtl/common/rl_ram_1r1w.sv
../../rtl/l1/rl_scope_order.sv
../../rtl/l1/rl_scope_park.sv
../../rtl/l1/rl_scope.sv
rl_fv_scope.sv
rl_fv_regfile.sv
