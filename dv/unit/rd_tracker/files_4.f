-f dv/unit/rd_tracker/files.f
-GNUM_WT=4
-GNUM_RT=4
