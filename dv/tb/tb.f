+incdir+dv/tb
dv/tb/htm_tb_pkg.sv
dv/tb/htm_tb_ref_model.sv
dv/tb/htm_tb_scoreboard.sv
dv/tb/htm_tb_mac.sv
dv/tb/htm_tb_sink.sv
dv/tb/htm_tb_apb.sv
dv/tb/htm_tb_optical.sv
dv/tb/htm_tb_pfc_monitor.sv
dv/tb/htm_tb_bank_monitor.sv
dv/tb/htm_tb_rewind_monitor.sv
dv/tb/tb_htm_top.sv
