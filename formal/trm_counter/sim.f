-f dv/unit/trm_counter/tb_trm_counter.f
