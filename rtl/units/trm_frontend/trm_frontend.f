rtl/units/trm_frontend/trm_frontend_pkg.sv
rtl/units/trm_frontend/trm_frontend_arb.sv
rtl/units/trm_frontend/trm_frontend_decode.sv
rtl/units/trm_frontend/trm_frontend_fetch.sv
rtl/units/trm_frontend/trm_frontend_route.sv
rtl/units/trm_frontend/trm_frontend_issue.sv
rtl/units/trm_frontend/trm_frontend.sv
