+incdir+dv/tb
dv/tb/tb_axil_if.sv
dv/tb/tb_ctrl_if.sv
dv/tb/tb_trm_pkg.sv
dv/tb/tb_host_mem.sv
dv/perf/tb_perf_pkg.sv
dv/perf/tb_perf_fabric.sv
dv/power/tb_power_target.sv
dv/power/tb_power.sv
