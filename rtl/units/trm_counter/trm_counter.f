rtl/units/trm_counter/trm_counter.sv
