-f dv/unit/wr/files.f
dv/unit/wr4/tb_wr4.sv
