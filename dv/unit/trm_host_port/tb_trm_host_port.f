+incdir+rtl/common
rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
-f rtl/units/trm_host_port/trm_host_port.f
dv/unit/trm_host_port/tb_trm_host_port.sv
