+define+TRM_ASAP7_MACROS
-f rtl/common/common.f
-f rtl/common/asap7_macros.f
-f dv/models/models.f
dv/unit/common/tb_trm_fifo.sv
dv/unit/common/tb_trm_ram.sv
dv/unit/common/tb_trm_ram_banked.sv
dv/unit/common/tb_trm_ram_paired.sv
