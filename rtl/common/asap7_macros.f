rtl/common/trm_ram_1p_macro.sv
rtl/common/trm_ram_1r1w_macro.sv
