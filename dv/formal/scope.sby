[tasks]
prove
induct
bmc
cover

[options]
prove: mode prove
induct: mode prove
induct: depth 6
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
induct: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_scope -G CHECK_BOUND=0 rl_pkg.sv rl_ram_1r1w.sv rl_scope_order.sv rl_scope_park.sv rl_scope.sv rl_fv_scope.sv
induct: read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_scope -G CHECK_BOUND=0 rl_pkg.sv rl_ram_1r1w.sv rl_scope_order.sv rl_scope_park.sv rl_scope.sv rl_fv_scope.sv
bmc: read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_scope -G STALL=1 -G BOUND=14 rl_pkg.sv rl_ram_1r1w.sv rl_scope_order.sv rl_scope_park.sv rl_scope.sv rl_fv_scope.sv
cover: read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_scope -G STALL=1 -G BOUND=14 rl_pkg.sv rl_ram_1r1w.sv rl_scope_order.sv rl_scope_park.sv rl_scope.sv rl_fv_scope.sv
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
