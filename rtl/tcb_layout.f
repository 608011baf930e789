-GNUM_WT=32
-GNUM_RT=32
-GNUM_STREAMS=64
-GRING_ENTRIES=512
-f rtl/tcb_sources.f
