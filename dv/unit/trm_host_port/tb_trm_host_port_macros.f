+define+TRM_ASAP7_MACROS
-f rtl/common/asap7_macros.f
-f dv/models/models.f
-f dv/unit/trm_host_port/tb_trm_host_port.f
