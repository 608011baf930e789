-f dv/unit/rd_return/files.f
-GNUM_RT=128
