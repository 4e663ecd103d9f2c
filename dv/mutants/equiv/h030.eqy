[gold]
read_slang --keep-hierarchy --top mkc_hn_tracker -G DATA_WIDTH=256 -G NUM_CPU_PORTS=1 -G HOME_TRACKERS=2 -G IO_WRITE_TRACKERS=2 -G EVICT_TRACKERS=1 -f gold.f
prep -top mkc_hn_tracker
memory_map
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox mkc_hn_home_tracker* mkc_hn_evict_tracker*
flatten
opt_clean

[gate]
read_slang --keep-hierarchy --top mkc_hn_tracker -G DATA_WIDTH=256 -G NUM_CPU_PORTS=1 -G HOME_TRACKERS=2 -G IO_WRITE_TRACKERS=2 -G EVICT_TRACKERS=1 -f gate.f
prep -top mkc_hn_tracker
memory_map
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
blackbox mkc_hn_home_tracker* mkc_hn_evict_tracker*
flatten
opt_clean

# A bridge write tracker's memory timeout flag is read only while its burst is open. The
# burst opens only after the command pick takes a want, and a want is only raised after an
# allocation, which clears the flag. The flag, the burst, the want, the state and the pick
# are therefore proved together from reset. The unchanged home and eviction trackers are
# black boxes, and two bridge write trackers keep the pick between them small.
[match *]
gold-nomatch /g_write.*\.u_tracker\.(mem_timed_[dq]|mem_open_[dq]|mem_want.*|mem_picked|state_[dq])/
gold-nomatch mem_want
gold-nomatch mem_request
gold-nomatch mem_grant
gold-nomatch mem_picked
gold-nomatch mem_found
gold-nomatch command_load
gold-nomatch /u_mem_pick\..*/

[collect *]

[strategy sat]
use sat
depth 5
timeout 30

[strategy pdr]
use sby
engine abc pdr
depth 20
