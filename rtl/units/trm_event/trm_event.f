rtl/units/trm_event/trm_event_irq.sv
rtl/units/trm_event/trm_event.sv
