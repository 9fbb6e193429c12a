+incdir+dv/tb
+incdir+rtl/common
dv/tb/tb_axil_if.sv
dv/tb/tb_ctrl_if.sv
dv/tb/tb_trm_pkg.sv
dv/tb/tb_host_mem.sv
dv/tb/tb_fabric.sv
dv/tb/tb_hold_monitor.sv
dv/tb/tb_trm_rma.sv
