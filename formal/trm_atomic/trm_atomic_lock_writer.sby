# Interlock grants of one writer, 32 locks and 2 cache lines, bounded to 14 cycles
#
# The unbounded engine did not converge within ten minutes, and each cycle
# past 14 doubles the time of the bounded one.
#
# The harness releases only grants that it has taken.

[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_trm_atomic_lock_writer -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_atomic_pkg.sv trm_fifo.sv trm_atomic_lock_writer.sv fv_trm_atomic_lock_writer.sv
prep -top fv_trm_atomic_lock_writer

[files]
rtl/common/trm_assert.svh
rtl/pkg/trm_pkg.sv
rtl/units/trm_atomic/trm_atomic_pkg.sv
rtl/common/trm_fifo.sv
rtl/units/trm_atomic/trm_atomic_lock_writer.sv
formal/trm_atomic/fv_trm_atomic_lock_writer.sv
