+define+AW_N_INST=1024
-f dv/top/top.f
