[tasks]
prove
bursts
cover

[options]
prove: mode prove
bursts: mode bmc
bursts: depth 13
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
bursts: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_l2_mshr rl_pkg.sv rl_fifo.sv rl_arb_rr_age.sv rl_ram_1r1w.sv rl_l2_mshr_pkg.sv rl_l2_wb.sv rl_l2_mshr_table.sv rl_l2_mshr_read.sv rl_l2_mshr_fill.sv rl_l2_mshr.sv rl_fv_l2_mshr.sv
bursts: read_slang -DSYNTHESIS -DRL_FORMAL -DRL_FV_BURSTS --top rl_fv_l2_mshr rl_pkg.sv rl_fifo.sv rl_arb_rr_age.sv rl_ram_1r1w.sv rl_l2_mshr_pkg.sv rl_l2_wb.sv rl_l2_mshr_table.sv rl_l2_mshr_read.sv rl_l2_mshr_fill.sv rl_l2_mshr.sv rl_fv_l2_mshr.sv
cover: read_slang -DSYNTHESIS -DRL_FORMAL --top rl_fv_l2_mshr rl_pkg.sv rl_fifo.sv rl_arb_rr_age.sv rl_ram_1r1w.sv rl_l2_mshr_pkg.sv rl_l2_wb.sv rl_l2_mshr_table.sv rl_l2_mshr_read.sv rl_l2_mshr_fill.sv rl_l2_mshr.sv rl_fv_l2_mshr.sv
prep -top rl_fv_l2_mshr
memory_map
opt_clean

[files]
../../rtl/rl_pkg.sv
../../rtl/common/rl_fifo.sv
../../rtl/common/rl_arb_rr_age.sv
../../rtl/common/rl_ram_1r1w.sv
../../rtl/l2/rl_l2_mshr_pkg.sv
../../rtl/l2/rl_l2_wb.sv
../../rtl/l2/rl_l2_mshr_table.sv
../../rtl/l2/rl_l2_mshr_read.sv
../../rtl/l2/rl_l2_mshr_fill.sv
../../rtl/l2/rl_l2_mshr.sv
rl_fv_l2_mshr.sv
