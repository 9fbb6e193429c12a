rtl/units/trm_counter/trm_counter_pkg.sv
rtl/units/trm_counter/trm_counter_list.sv
rtl/units/trm_counter/trm_counter_engine.sv
rtl/units/trm_counter/trm_counter_release.sv
rtl/units/trm_counter/trm_counter.sv
