dv/tb/rl_axi_delay.sv
dv/tb/rl_tb_top.sv
