[gold]
read_slang --top mkc_hn_ingress -G DATA_WIDTH=256 -G NUM_CPU_PORTS=1 -G HOME_TRACKERS=8 -G IO_WRITE_TRACKERS=8 -G IO_WRITE_TAGS=8 -G EVICT_TRACKERS=1 -f gold.f
prep -top mkc_hn_ingress
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang --top mkc_hn_ingress -G DATA_WIDTH=256 -G NUM_CPU_PORTS=1 -G HOME_TRACKERS=8 -G IO_WRITE_TRACKERS=8 -G IO_WRITE_TAGS=8 -G EVICT_TRACKERS=1 -f gate.f
prep -top mkc_hn_ingress
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# The settled flag of an eviction tracker differs, and every reader ANDs it with the tracker's
# allocated flag, a constant 0. The status vectors and the reader terms built from them stay
# out of the matching, so each reader is proved whole, with its settled flops from reset.
[match *]
gold-nomatch status
gold-nomatch u_*.status
gold-nomatch u_response.g_check*.status_hit
gold-nomatch u_data.g_check*.hit
gold-nomatch u_request.g_check*.hit
gold-nomatch u_request.g_check*.live
gold-nomatch u_request.g_verdict*.hit
gold-nomatch u_request.g_verdict*.live
gold-nomatch u_request.settled_q

[collect *]

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
depth 20
