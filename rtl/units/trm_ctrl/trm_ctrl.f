rtl/units/trm_ctrl/trm_ctrl.sv
