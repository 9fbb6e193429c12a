rtl/units/trm_atomic/trm_atomic_pkg.sv
rtl/units/trm_atomic/trm_atomic_tickets.sv
rtl/units/trm_atomic/trm_atomic_lock_writer.sv
rtl/units/trm_atomic/trm_atomic_lock.sv
rtl/units/trm_atomic/trm_atomic_lru.sv
rtl/units/trm_atomic/trm_atomic_lines.sv
rtl/units/trm_atomic/trm_atomic_wait.sv
rtl/units/trm_atomic/trm_atomic_lookup.sv
rtl/units/trm_atomic/trm_atomic_alu.sv
rtl/units/trm_atomic/trm_atomic_fpadd_lzc.sv
rtl/units/trm_atomic/trm_atomic_fpadd.sv
rtl/units/trm_atomic/trm_atomic_exec.sv
rtl/units/trm_atomic/trm_atomic.sv
