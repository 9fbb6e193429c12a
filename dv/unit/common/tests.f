-f rtl/common/common.f
dv/unit/common/tb_trm_fifo.sv
dv/unit/common/tb_trm_rr_arb.sv
dv/unit/common/tb_trm_ram.sv
dv/unit/common/tb_trm_ram_banked.sv
dv/unit/common/tb_trm_ram_paired.sv
dv/unit/common/tb_trm_clocking.sv
