+define+HM_SMALL
-f dv/unit/tb_mod/files.f
