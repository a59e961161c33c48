-f dv/dpc/top/tb_dpc/files.f
