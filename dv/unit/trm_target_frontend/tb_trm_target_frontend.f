+incdir+rtl/common
rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
-f rtl/units/trm_target_frontend/trm_target_frontend.f
dv/unit/trm_target_frontend/tb_trm_target_frontend.sv
