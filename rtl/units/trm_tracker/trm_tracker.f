rtl/units/trm_tracker/trm_tracker_tags.sv
rtl/units/trm_tracker/trm_tracker_map.sv
rtl/units/trm_tracker/trm_tracker.sv
