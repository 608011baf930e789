-f dv/unit/wr_tracker/files.f
-GNUM_WT=4
-GNUM_RT=4
-GLEAVE_LINK=1
