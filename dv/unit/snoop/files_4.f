-f dv/unit/snoop/files.f
-GNUM_WT=4
-GNUM_RT=4
