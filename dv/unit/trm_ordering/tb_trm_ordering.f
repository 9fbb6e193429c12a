+incdir+rtl/common
rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
-f rtl/units/trm_ordering/trm_ordering.f
dv/unit/trm_ordering/tb_trm_ordering.sv
