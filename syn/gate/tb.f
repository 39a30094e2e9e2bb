+incdir+rtl/include
+incdir+dv/tb
dv/checkers/alb_chk_pkg.sv
dv/tb/tb_defs.sv
dv/tb/tb_pkg.sv
dv/tb/tb_axi_mem.sv
dv/tb/tb_clients.sv
dv/tb/tb_snoop_agent.sv
dv/tb/tb.sv
