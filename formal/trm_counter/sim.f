-f dv/unit/trm_counter/tb_trm_counter.f
formal/trm_counter/fv_trm_counter_release_inv.sv
