[tasks]
age3
age16
cover

[options]
age3: mode prove
age16: mode prove
cover: mode cover
cover: depth 24

[engines]
age3: abc pdr
age16: abc pdr
cover: smtbmc yices

[script]
age3: read_slang -DSYNTHESIS --top rl_fv_arb -G AGE_LIMIT=3 -G STALL=2 -G WAIT_BOUND=9 rl_arb_rr_age.sv rl_fv_arb.sv
age16: read_slang -DSYNTHESIS --top rl_fv_arb -G AGE_LIMIT=16 -G STALL=2 -G WAIT_BOUND=8 rl_arb_rr_age.sv rl_fv_arb.sv
cover: read_slang -DSYNTHESIS --top rl_fv_arb -G AGE_LIMIT=3 -G STALL=2 -G WAIT_BOUND=9 rl_arb_rr_age.sv rl_fv_arb.sv
prep -top rl_fv_arb
memory_map
opt_clean

[files]
../../rtl/common/rl_arb_rr_age.sv
rl_fv_arb.sv
