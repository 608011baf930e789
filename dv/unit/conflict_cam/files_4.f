-f dv/unit/conflict_cam/files.f
-GNUM_WT=4
-GNUM_RT=4
