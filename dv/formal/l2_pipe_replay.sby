[tasks]
induct
cover
progress

[options]
induct: mode prove
induct: depth 4
cover: mode cover
cover: depth 24
progress: mode bmc
progress: depth 24

[engines]
induct: smtbmc yices
cover: smtbmc yices
progress: smtbmc yices

[script]
induct: read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_l2_pipe_replay -G DEPTH=4 rl_pkg.sv rl_l2_pipe_pkg.sv rl_l2_pipe_replay.sv rl_fv_l2_pipe_replay.sv
cover: read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_l2_pipe_replay -G DEPTH=4 rl_pkg.sv rl_l2_pipe_pkg.sv rl_l2_pipe_replay.sv rl_fv_l2_pipe_replay.sv
progress: read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_l2_pipe_replay -G DEPTH=4 -G PROGRESS=1 rl_pkg.sv rl_l2_pipe_pkg.sv rl_l2_pipe_replay.sv rl_fv_l2_pipe_replay.sv
prep -top rl_fv_l2_pipe_replay
memory_map
opt_clean

[files]
../../rtl/rl_pkg.sv
../../rtl/l2/rl_l2_pipe_pkg.sv
../../rtl/l2/rl_l2_pipe_replay.sv
rl_fv_l2_pipe_replay.sv
