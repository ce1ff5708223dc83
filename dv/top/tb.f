-Idv/top
dv/top/tb_model_pkg.sv
dv/top/tb_ray_source.sv
dv/top/tb_packet_sink.sv
dv/top/tb_apb_master.sv
dv/top/tb_axi_memory.sv
dv/top/tb_hit_source.sv
dv/top/tb_hit_sink.sv
dv/top/tb_scoreboard.sv
dv/top/tb_hit_scoreboard.sv
dv/top/tb_top.sv
