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
read_slang -DSYNTHESIS --top rl_fv_l2_pipe_replay -G DEPTH=4 rl_pkg.sv rl_l2_pipe_pkg.sv rl_l2_pipe_replay.sv rl_fv_l2_pipe_replay.sv
prep -top rl_fv_l2_pipe_replay
memory_map
opt_clean

[files]
../../rtl/rl_pkg.sv
../../rtl/l2/rl_l2_pipe_pkg.sv
../../rtl/l2/rl_l2_pipe_replay.sv
rl_fv_l2_pipe_replay.sv
