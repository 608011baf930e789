-GNUM_WT=32
-GNUM_RT=32
-GNUM_STREAMS=64
-GRING_ENTRIES=512
rtl/sim/fakeregfile_64x64.v
-f rtl/tcb_sources.f
