rtl/units/trm_tracker/trm_tracker_pkg.sv
rtl/units/trm_tracker/trm_tracker_tags.sv
rtl/units/trm_tracker/trm_tracker_map.sv
rtl/units/trm_tracker/trm_tracker_issue.sv
rtl/units/trm_tracker/trm_tracker_decide.sv
rtl/units/trm_tracker/trm_tracker_write.sv
rtl/units/trm_tracker/trm_tracker_handback.sv
rtl/units/trm_tracker/trm_tracker_entries.sv
rtl/units/trm_tracker/trm_tracker_cpl.sv
rtl/units/trm_tracker/trm_tracker.sv
