+incdir+rtl/common
rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
-f rtl/units/trm_atomic/trm_atomic.f
dv/unit/trm_atomic/tb_trm_atomic_pipe.sv
