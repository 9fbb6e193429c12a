rtl/units/trm_counter/trm_counter_pkg.sv
rtl/units/trm_counter/trm_counter_flop_queue.sv
rtl/units/trm_counter/trm_counter_list.sv
rtl/units/trm_counter/trm_counter_engine.sv
rtl/units/trm_counter/trm_counter_walker.sv
rtl/units/trm_counter/trm_counter_sweep.sv
rtl/units/trm_counter/trm_counter_slots.sv
rtl/units/trm_counter/trm_counter.sv
