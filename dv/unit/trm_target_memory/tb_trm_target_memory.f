+incdir+rtl/common
rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
-f rtl/units/trm_target_memory/trm_target_memory.f
dv/unit/trm_target_memory/tb_trm_target_memory.sv
