// Tahiti-RMA file list
rtl/pkg/trm_pkg.sv
-f rtl/common/common.f
rtl/top/trm_rma.sv
