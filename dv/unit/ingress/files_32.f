-f dv/unit/ingress/files.f
-GNUM_WT=32
-GNUM_RT=32
