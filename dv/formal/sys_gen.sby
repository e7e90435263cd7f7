[tasks]
safety
safety_small
progress_small
cover_small

[options]
safety: mode prove
safety: depth 6
safety_small: mode prove
safety_small: depth 6
progress_small: mode bmc
progress_small: depth 64
cover_small: mode cover
cover_small: depth 50

[engines]
safety: smtbmc yices
safety_small: smtbmc yices
progress_small: abc bmc3
cover_small: smtbmc yices

[script]
safety: read_slang -DSYNTHESIS --top rl_fv_sys_gen rl_pkg.sv rl_sys_gen.sv rl_fv_sys_gen.sv
safety_small: read_slang -DSYNTHESIS --top rl_fv_sys_gen -G GEN_LATENCY=1 -G GEN_SETTLE=2 rl_pkg.sv rl_sys_gen.sv rl_fv_sys_gen.sv
progress_small: read_slang -DSYNTHESIS --top rl_fv_sys_gen -G GEN_LATENCY=1 -G GEN_SETTLE=2 -G HELPERS=0 -G PROGRESS=1 -G HOLD_BOUND=40 -G SWEEP_BOUND=4 -G WAIT_BOUND=16 rl_pkg.sv rl_sys_gen.sv rl_fv_sys_gen.sv
cover_small: read_slang -DSYNTHESIS --top rl_fv_sys_gen -G GEN_LATENCY=1 -G GEN_SETTLE=2 -G HELPERS=0 -G PROGRESS=1 -G HOLD_BOUND=40 -G SWEEP_BOUND=4 -G WAIT_BOUND=16 rl_pkg.sv rl_sys_gen.sv rl_fv_sys_gen.sv
prep -top rl_fv_sys_gen
memory_map
opt_clean

[files]
../../rtl/rl_pkg.sv
../../rtl/sys/rl_sys_gen.sv
rl_fv_sys_gen.sv
