rtl/units/trm_ordering/trm_ordering_pkg.sv
rtl/units/trm_ordering/trm_ordering_park.sv
rtl/units/trm_ordering/trm_ordering_merge.sv
rtl/units/trm_ordering/trm_ordering.sv
