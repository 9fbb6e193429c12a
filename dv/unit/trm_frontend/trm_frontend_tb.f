rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
-f rtl/units/trm_frontend/trm_frontend.f
dv/unit/trm_frontend/trm_frontend_tb.sv
