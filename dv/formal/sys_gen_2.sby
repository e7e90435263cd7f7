[tasks]
safety
progress

[options]
mode prove

[engines]
abc pdr

[script]
safety: read_slang -DSYNTHESIS --top rl_fv_sys_gen -G GEN_LATENCY=2 -G GEN_SETTLE=4 -G HELD_LAG=4 rl_pkg.sv rl_sys_gen.sv rl_fv_sys_gen.sv
progress: read_slang -DSYNTHESIS --top rl_fv_sys_gen -G GEN_LATENCY=2 -G GEN_SETTLE=4 -G HELD_LAG=4 -G PROGRESS=1 rl_pkg.sv rl_sys_gen.sv rl_fv_sys_gen.sv
prep -top rl_fv_sys_gen
memory_map
opt_clean

[files]
../../rtl/rl_pkg.sv
../../../../build/formal/sysrtl/rl_sys_gen.sv
rl_fv_sys_gen.sv
