// Tahiti-RMA file list
rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
-f rtl/units/trm_ctrl/trm_ctrl.f
-f rtl/units/trm_frontend/trm_frontend.f
-f rtl/units/trm_ordering/trm_ordering.f
-f rtl/units/trm_tracker/trm_tracker.f
-f rtl/units/trm_initiator/trm_initiator.f
-f rtl/units/trm_target_frontend/trm_target_frontend.f
-f rtl/units/trm_target_memory/trm_target_memory.f
-f rtl/units/trm_atomic/trm_atomic.f
-f rtl/units/trm_counter/trm_counter.f
-f rtl/units/trm_event/trm_event.f
-f rtl/units/trm_host_port/trm_host_port.f
rtl/top/trm_rma.sv
