rtl/units/trm_target_frontend/trm_target_frontend_pkg.sv
rtl/units/trm_target_frontend/trm_target_frontend_table.sv
rtl/units/trm_target_frontend/trm_target_frontend_check.sv
rtl/units/trm_target_frontend/trm_target_frontend.sv
