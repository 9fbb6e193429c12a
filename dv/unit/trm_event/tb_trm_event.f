+incdir+rtl/common
rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
-f rtl/units/trm_event/trm_event.f
dv/unit/trm_event/tb_trm_event.sv
