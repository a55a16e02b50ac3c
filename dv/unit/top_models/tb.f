-f dv/tb/tb_top_models.f
