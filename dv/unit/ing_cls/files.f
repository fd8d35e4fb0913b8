dv/unit/ing_cls/tb_ing_cls.sv
dv/tb/omp_cover_cam.sv
