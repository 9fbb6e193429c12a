rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
-f rtl/units/trm_ctrl/trm_ctrl.f
dv/unit/trm_ctrl/trm_ctrl_tb.sv
