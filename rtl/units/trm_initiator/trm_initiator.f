rtl/units/trm_initiator/trm_initiator_pkg.sv
rtl/units/trm_initiator/trm_initiator_segment.sv
rtl/units/trm_initiator/trm_initiator_read.sv
rtl/units/trm_initiator/trm_initiator_build.sv
rtl/units/trm_initiator/trm_initiator_ahead.sv
rtl/units/trm_initiator/trm_initiator.sv
