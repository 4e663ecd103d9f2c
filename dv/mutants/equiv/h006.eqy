[gold]
read_slang --keep-hierarchy --top mkc_hn_tracker -G DATA_WIDTH=256 -G NUM_CPU_PORTS=1 -G HOME_TRACKERS=2 -G IO_WRITE_TRACKERS=2 -G EVICT_TRACKERS=1 -f gold.f
prep -top mkc_hn_tracker
memory_map
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox mkc_hn_home_tracker* mkc_hn_write_tracker*
flatten
opt_clean

[gate]
read_slang --keep-hierarchy --top mkc_hn_tracker -G DATA_WIDTH=256 -G NUM_CPU_PORTS=1 -G HOME_TRACKERS=2 -G IO_WRITE_TRACKERS=2 -G EVICT_TRACKERS=1 -f gate.f
prep -top mkc_hn_tracker
memory_map
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox mkc_hn_home_tracker* mkc_hn_write_tracker*
flatten
opt_clean

# The eviction tracker's requester phase is read only by the timeout wheel, where it is
# masked by a deadline that is never armed. The wheel's state is proved from reset, since a
# free scan index could point past the last tracker. The unchanged home and bridge write
# trackers are black boxes, and two of each keep the wheel small.
[match *]
gold-nomatch *phase_open*
gold-nomatch *timeout_hit*
gold-nomatch fire_*
gold-nomatch u_deadlines.armed_q
gold-nomatch u_deadlines.due_d
gold-nomatch u_deadlines.visit_due_q
gold-nomatch u_deadlines.rearmed_q
gold-nomatch u_deadlines.scan_q
gold-nomatch u_deadlines.visit_*
gold-nomatch u_deadlines.fire_*
gold-nomatch u_deadlines.deliver
gold-nomatch u_deadlines.hold
gold-nomatch u_deadlines.g_tracker*

[collect *]

[strategy sat]
use sat
depth 5
timeout 30

[strategy pdr]
use sby
engine abc pdr
depth 20
