-f dv/unit/wr_tracker/files.f
-GLEAVE_LINK=1
