# Row 33: the reset value of the release wait report
read_slang -DSYNTHESIS --top rl_scope_report_view {gold}/syn/asap7_macros.sv {gold}/rtl/rl_pkg.sv {gold}/rtl/common/rl_ram_1r1w.sv {gold}/rtl/l1/rl_scope_order.sv {gold}/rtl/l1/rl_scope_park.sv {gold}/rtl/l1/rl_scope.sv {eqy}/rl_scope_report_view.sv
prep -top rl_scope_report_view
rename rl_scope_report_view gold
design -stash gold

read_slang -DSYNTHESIS --top rl_scope_report_view {gate}/syn/asap7_macros.sv {gate}/rtl/rl_pkg.sv {gate}/rtl/common/rl_ram_1r1w.sv {gate}/rtl/l1/rl_scope_order.sv {gate}/rtl/l1/rl_scope_park.sv {gate}/rtl/l1/rl_scope.sv {eqy}/rl_scope_report_view.sv
prep -top rl_scope_report_view
rename rl_scope_report_view gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
dffunmap

# Every signal of the same name is matched except the wait register and the
# nets between it and the view's output
equiv_make -blacklist {eqy}/m33.blacklist gold gate equiv
hierarchy -top equiv
opt_clean
equiv_simple -seq 2
equiv_status -assert
