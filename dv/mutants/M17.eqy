# Padding leaf of the round-robin pick
# The padding leaves exist only when NUM is not a power of two, which the
# interface forbids, so the proof is run at the shipped size of 128.
[gold]
read -sv gold/rtl/tcb_rr_pick.v
chparam -set NUM 128 tcb_rr_pick
prep -top tcb_rr_pick

[gate]
read -sv gate/rtl/tcb_rr_pick.v
chparam -set NUM 128 tcb_rr_pick
prep -top tcb_rr_pick

[collect *]
group *

[strategy sat]
use sat
depth 1
