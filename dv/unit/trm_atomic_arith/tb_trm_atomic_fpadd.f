+incdir+rtl/common
rtl/pkg/trm_pkg.sv
rtl/units/trm_atomic/trm_atomic_fpadd_lzc.sv
rtl/units/trm_atomic/trm_atomic_fpadd.sv
dv/unit/trm_atomic_arith/tb_trm_atomic_fpadd.sv
