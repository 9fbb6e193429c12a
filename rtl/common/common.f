+incdir+rtl/common
rtl/common/trm_sync.sv
rtl/common/trm_rst_sync.sv
rtl/common/trm_clk_gate.sv
rtl/common/trm_ram_1p.sv
rtl/common/trm_ram_1r1w.sv
rtl/common/trm_ram_banked.sv
rtl/common/trm_ram_paired.sv
rtl/common/trm_fifo.sv
rtl/common/trm_fifo_ram.sv
rtl/common/trm_skid.sv
rtl/common/trm_rr_arb.sv
