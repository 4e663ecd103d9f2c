[gold]
read_slang --top mkc_oe_fence -G NUM_WR_TRACKERS=8 -G NUM_RD_TRACKERS=8 -G NUM_STREAMS=1 -f gold.f
prep -top mkc_oe_fence
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang --top mkc_oe_fence -G NUM_WR_TRACKERS=8 -G NUM_RD_TRACKERS=8 -G NUM_STREAMS=1 -f gate.f
prep -top mkc_oe_fence
async2sync
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# The stale fenced bit is only read through id_match, which needs the tail bit, so the
# three stay out of the matching and are proved together from reset.
[match *]
gold-nomatch order_fenced_q*
gold-nomatch order_tail_q*
gold-nomatch id_match*

[collect *]

[strategy pdr]
use sby
engine abc pdr
depth 20
