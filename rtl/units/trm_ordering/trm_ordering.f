rtl/units/trm_ordering/trm_ordering_pkg.sv
rtl/units/trm_ordering/trm_ordering_pick.sv
rtl/units/trm_ordering/trm_ordering_park.sv
rtl/units/trm_ordering/trm_ordering_merge.sv
rtl/units/trm_ordering/trm_ordering_blocked.sv
rtl/units/trm_ordering/trm_ordering_posts.sv
rtl/units/trm_ordering/trm_ordering_sweep.sv
rtl/units/trm_ordering/trm_ordering_decide.sv
rtl/units/trm_ordering/trm_ordering_issue.sv
rtl/units/trm_ordering/trm_ordering_counts.sv
rtl/units/trm_ordering/trm_ordering_fenced.sv
rtl/units/trm_ordering/trm_ordering_regs.sv
rtl/units/trm_ordering/trm_ordering_shadow.sv
rtl/units/trm_ordering/trm_ordering.sv
