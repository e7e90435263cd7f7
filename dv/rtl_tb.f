dv/tb/rl_axi_delay.sv
dv/tb/rl_tb_top.sv
dv/tb/rl_cover_tile.sv
dv/tb/rl_cover_bank.sv
dv/tb/rl_cover_top.sv
