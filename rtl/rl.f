rtl/rl_pkg.sv
rtl/common/rl_fifo.sv
rtl/common/rl_axi_check.sv
rtl/common/rl_arb_rr_age.sv
rtl/common/rl_ram_sp.sv
rtl/common/rl_ram_1r1w.sv
rtl/xbar/rl_xbar_req_bank.sv
rtl/xbar/rl_xbar_rsp_port.sv
rtl/xbar/rl_xbar.sv
rtl/l1/rl_l1_check.sv
rtl/l1/rl_l1_mshr.sv
rtl/l1/rl_l1_fill.sv
rtl/l1/rl_l1_rsp.sv
rtl/l1/rl_scope_order.sv
rtl/l1/rl_scope_park.sv
rtl/l1/rl_scope.sv
rtl/l1/rl_l1_lookup.sv
rtl/l1/rl_l1_xreq.sv
rtl/l1/rl_l1_data.sv
rtl/l1/rl_l1_core.sv
rtl/l1/rl_l1.sv
rtl/l2/rl_l2_pipe_pkg.sv
rtl/l2/rl_l2_atom_int.sv
rtl/l2/rl_l2_atom_fadd.sv
rtl/l2/rl_l2_atom.sv
rtl/l2/rl_l2_mshr_pkg.sv
rtl/l2/rl_l2_wb.sv
rtl/l2/rl_l2_mshr_table.sv
rtl/l2/rl_l2_mshr_read.sv
rtl/l2/rl_l2_mshr_fill.sv
rtl/l2/rl_l2_mshr.sv
rtl/l2/rl_l2_pipe_input.sv
rtl/l2/rl_l2_pipe_replay.sv
rtl/l2/rl_l2_pipe_data.sv
rtl/l2/rl_l2_pipe_front.sv
rtl/l2/rl_l2_pipe_decide.sv
rtl/l2/rl_l2_pipe_stage.sv
rtl/l2/rl_l2_pipe.sv
rtl/l2/rl_l2_wt.sv
rtl/l2/rl_l2_bank.sv
rtl/l2/rl_mem_mux.sv
rtl/csr/rl_csr_counter.sv
rtl/csr/rl_csr.sv
rtl/sys/rl_sys_gen.sv
rtl/sys/rl_sys.sv
rtl/rl_top.sv
