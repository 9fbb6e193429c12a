+define+TRM_ASAP7_MACROS
-f rtl/common/asap7_macros.f
-f dv/models/models.f
-f dv/unit/trm_tracker/tb_trm_tracker.f
