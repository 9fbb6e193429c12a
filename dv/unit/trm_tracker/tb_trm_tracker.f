+define+TRM_STOP_ON_ASSERT
+incdir+rtl/common
rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
-f rtl/units/trm_tracker/trm_tracker.f
dv/unit/trm_tracker/tb_trm_tracker.sv
