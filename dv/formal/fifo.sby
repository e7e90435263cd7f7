[tasks]
depth3
depth4
cover

[options]
depth3: mode prove
depth4: mode prove
cover: mode cover
cover: depth 12

[engines]
depth3: abc pdr
depth4: abc pdr
cover: smtbmc yices

[script]
depth3: read_slang -DSYNTHESIS --top rl_fv_fifo -G DEPTH=3 rl_fifo.sv rl_fv_fifo.sv
depth4: read_slang -DSYNTHESIS --top rl_fv_fifo -G DEPTH=4 rl_fifo.sv rl_fv_fifo.sv
cover: read_slang -DSYNTHESIS --top rl_fv_fifo -G DEPTH=3 rl_fifo.sv rl_fv_fifo.sv
prep -top rl_fv_fifo
memory_map
opt_clean

[files]
../../rtl/common/rl_fifo.sv
rl_fv_fifo.sv
