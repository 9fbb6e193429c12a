+define+TRM_ASAP7_MACROS
-f rtl/common/asap7_macros.f
-f dv/models/models.f
-f dv/unit/trm_atomic/tb_trm_atomic_pipe.f
