rtl/units/trm_atomic/trm_atomic_lock_writer.sv
rtl/units/trm_atomic/trm_atomic_lock.sv
rtl/units/trm_atomic/trm_atomic.sv
