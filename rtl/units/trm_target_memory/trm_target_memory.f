rtl/units/trm_target_memory/trm_target_memory_pkg.sv
rtl/units/trm_target_memory/trm_target_memory_beat_ram.sv
rtl/units/trm_target_memory/trm_target_memory_slot_ram.sv
rtl/units/trm_target_memory/trm_target_memory_put_fill.sv
rtl/units/trm_target_memory/trm_target_memory_put_lock.sv
rtl/units/trm_target_memory/trm_target_memory_put_burst.sv
rtl/units/trm_target_memory/trm_target_memory_put_stream.sv
rtl/units/trm_target_memory/trm_target_memory_put_resp.sv
rtl/units/trm_target_memory/trm_target_memory_put.sv
rtl/units/trm_target_memory/trm_target_memory_get.sv
rtl/units/trm_target_memory/trm_target_memory_areq.sv
rtl/units/trm_target_memory/trm_target_memory_rsp.sv
rtl/units/trm_target_memory/trm_target_memory.sv
