+incdir+dv/tb/top
+incdir+dv/tb/identify
dv/tb/plant/ozk_plant_pkg.sv
dv/tb/top/ozk_tb_limiter_pkg.sv
dv/tb/top/ozk_tb_pkg.sv
dv/tb/top/ozk_tb_chain_if.sv
dv/tb/top/ozk_tb_apb_master.sv
dv/tb/plant/ozk_tb_plant.sv
dv/tb/top/ozk_tb_top.sv
