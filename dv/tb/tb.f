-f rtl/trm_rma.f
+incdir+dv/tb
dv/tb/tb_axil_if.sv
dv/tb/tb_ctrl_if.sv
dv/tb/tb_trm_pkg.sv
dv/tb/tb_host_mem.sv
dv/tb/tb_fabric.sv
dv/tb/tb_hold_monitor.sv
dv/tb/tb_trm_cover.sv
dv/tb/tb_trm_event_cover.sv
dv/tb/tb_trm_rma.sv
