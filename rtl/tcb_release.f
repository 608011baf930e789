-GNUM_WT=128
-GNUM_RT=128
-GNUM_STREAMS=64
-GRING_ENTRIES=512
rtl/sim/fakeregfile_128x64.v
-f rtl/tcb_sources.f
