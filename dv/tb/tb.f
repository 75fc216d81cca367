dv/tb/dhn_tb_pkg.sv
-f dv/ref/ref.f
dv/tb/dhn_tb_mesh.sv
dv/tb/dhn_tb_agent.sv
dv/tb/dhn_tb_axi_mem.sv
dv/tb/dhn_tb_apb.sv
dv/tb/dhn_tb_io.sv
dv/tb/dhn_tb_top.sv
dv/tb/dhn_tb_perf.sv
