+define+AW_N_INST=128
-f dv/top/top.f
