[gold]
read_slang --top mkc_hn_home_tracker -G DATA_WIDTH=512 -G NUM_CPU_PORTS=4 -G EVICT_TRACKERS=4 -f gold.f
prep -top mkc_hn_home_tracker
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang --top mkc_hn_home_tracker -G DATA_WIDTH=512 -G NUM_CPU_PORTS=4 -G EVICT_TRACKERS=4 -f gate.f
prep -top mkc_hn_home_tracker
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# The dirty flag is read only after a snoop response has written it, or under a snoop
# timeout that masks it. The flag stays out of the matching, and so do the two signals that
# carry the response and the timeout to its readers.
[match *]
gold-nomatch dirty_q
gold-nomatch dirty_d
gold-nomatch settled
gold-nomatch snoop_timed_d

[collect *]

[strategy pdr]
use sby
engine abc pdr
depth 20
