+incdir+rtl/common
rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
-f rtl/units/trm_initiator/trm_initiator.f
dv/unit/trm_initiator/tb_trm_initiator.sv
