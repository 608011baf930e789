-GNUM_WT=4
-GNUM_RT=4
-GNUM_STREAMS=4
-GRING_ENTRIES=32
rtl/sim/fakeregfile_128x64.v
-f rtl/tcb_sources.f
