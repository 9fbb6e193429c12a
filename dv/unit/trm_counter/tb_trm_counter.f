+incdir+rtl/common
rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
-f rtl/units/trm_counter/trm_counter.f
dv/unit/trm_counter/tb_trm_counter_pkg.sv
dv/unit/trm_counter/tb_trm_counter.sv
