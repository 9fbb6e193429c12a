rtl/units/trm_target_memory/trm_target_memory_pkg.sv
rtl/units/trm_target_memory/trm_target_memory_put.sv
rtl/units/trm_target_memory/trm_target_memory_get.sv
rtl/units/trm_target_memory/trm_target_memory_areq.sv
rtl/units/trm_target_memory/trm_target_memory_rsp.sv
rtl/units/trm_target_memory/trm_target_memory.sv
