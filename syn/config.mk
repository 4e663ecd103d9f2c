export PLATFORM        = asap7
export DESIGN_NICKNAME = mkc_iocu

# CUTS
# CUT picks the top module and its parameters. make synth runs the default
# design. The layouts run reduced cuts, because the default design is several
# times what this machine can place and route.
CUT ?= default

TOP_default    = mkc_iocu
PARAMS_default =

TOP_small    = mkc_iocu
PARAMS_small = DATA_WIDTH 256 NUM_WR_TRACKERS 8 NUM_RD_TRACKERS 8 NUM_STREAMS 1 NUM_SLICES 2

TOP_order_32x48x8    = mkc_order_engine
PARAMS_order_32x48x8 = NUM_WR_TRACKERS 32 NUM_RD_TRACKERS 48 NUM_STREAMS 8

TOP_order_24x36x8    = mkc_order_engine
PARAMS_order_24x36x8 = NUM_WR_TRACKERS 24 NUM_RD_TRACKERS 36 NUM_STREAMS 8

TOP_order_16x24x4    = mkc_order_engine
PARAMS_order_16x24x4 = NUM_WR_TRACKERS 16 NUM_RD_TRACKERS 24 NUM_STREAMS 4

TOP_frontend_small    = mkc_axi_frontend
PARAMS_frontend_small = DATA_WIDTH 256 NUM_WR_TRACKERS 8 NUM_RD_TRACKERS 8 NUM_STREAMS 1

TOP_frontend_mixed    = mkc_axi_frontend
PARAMS_frontend_mixed = DATA_WIDTH 256 NUM_WR_TRACKERS 32 NUM_RD_TRACKERS 48 NUM_STREAMS 4

TOP_rd_tracker_mixed    = mkc_rd_tracker
PARAMS_rd_tracker_mixed = DATA_WIDTH 256 NUM_RD_TRACKERS 48 NUM_STREAMS 4

TOP_rd_tracker_24x4    = mkc_rd_tracker
PARAMS_rd_tracker_24x4 = DATA_WIDTH 256 NUM_RD_TRACKERS 24 NUM_STREAMS 4

TOP_wr_tracker_32x8    = mkc_wr_tracker
PARAMS_wr_tracker_32x8 = NUM_WR_TRACKERS 32 NUM_STREAMS 8

TOP_regs_default    = mkc_regs
PARAMS_regs_default =

TOP_containment_default    = mkc_containment
PARAMS_containment_default =

TOP_containment_mixed    = mkc_containment
PARAMS_containment_mixed = NUM_WR_TRACKERS 32 NUM_RD_TRACKERS 48 NUM_STREAMS 4

TOP_fabric_port_default    = mkc_fabric_port
PARAMS_fabric_port_default =

TOP_fabric_port_mixed    = mkc_fabric_port
PARAMS_fabric_port_mixed = DATA_WIDTH 256 NUM_WR_TRACKERS 32 NUM_RD_TRACKERS 48 NUM_SLICES 4

# The request pipeline and the ingress of the home, timed alone at the default size.
TOP_hn_pipeline_default    = mkc_hn_pipeline
PARAMS_hn_pipeline_default =
LIST_hn_pipeline_default   = rtl/mkc_home.f
MACROS_hn_pipeline_default = fakeram_256x64 fakeram7_128x64

TOP_ingress_default    = mkc_hn_ingress
PARAMS_ingress_default =
LIST_ingress_default   = rtl/mkc_home.f

# The other units of the home at the default size. The data and memory cuts are laid
# out, and the rest are synthesized and timed alone. The data buffer's 1R1W RAM is
# tiled from the fakeregfile macros that every cut reads.
TOP_hn_tracker_default    = mkc_hn_tracker
PARAMS_hn_tracker_default =
LIST_hn_tracker_default   = rtl/mkc_home.f

TOP_hn_snoop_default    = mkc_hn_snoop
PARAMS_hn_snoop_default =
LIST_hn_snoop_default   = rtl/mkc_home.f

TOP_hn_data_default    = mkc_hn_data
PARAMS_hn_data_default =
LIST_hn_data_default   = rtl/mkc_home.f

TOP_hn_memory_default    = mkc_hn_memory
PARAMS_hn_memory_default =
LIST_hn_memory_default   = rtl/mkc_home.f

TOP_hn_egress_default    = mkc_hn_egress
PARAMS_hn_egress_default =
LIST_hn_egress_default   = rtl/mkc_home.f

TOP_hn_regs_default    = mkc_hn_regs
PARAMS_hn_regs_default =
LIST_hn_regs_default   = rtl/mkc_home.f

# The egress at the default size is about 41,000 cells, most of it in the tracker picks
# of every port. Its layout cut keeps every tracker, so each pick keeps its width, and
# has one CPU port.
TOP_hn_egress_1port    = mkc_hn_egress
PARAMS_hn_egress_1port = NUM_CPU_PORTS 1
LIST_hn_egress_1port   = rtl/mkc_home.f

# The snoop unit at the default size is about 40,000 cells with over a nanosecond of
# setup slack before placement. Its layout cut has 16 home, 8 bridge write and 4
# eviction trackers at the default data width and port count.
TOP_hn_snoop_16x8x4    = mkc_hn_snoop
PARAMS_hn_snoop_16x8x4 = HOME_TRACKERS 16 IO_WRITE_TRACKERS 8 EVICT_TRACKERS 4
LIST_hn_snoop_16x8x4   = rtl/mkc_home.f

# The registers and error log at the default size are about 76,000 cells, most of it
# in the tracker lookups of the error sources, and meet setup by 1.28 ns before
# placement. Their layout cut has the tracker counts of the tracker set's cut.
TOP_hn_regs_8x8x2    = mkc_hn_regs
PARAMS_hn_regs_8x8x2 = HOME_TRACKERS 8 IO_WRITE_TRACKERS 8 EVICT_TRACKERS 2
LIST_hn_regs_8x8x2   = rtl/mkc_home.f

# The tracker set at the default size is about 160,000 cells, almost all of it per
# tracker, and meets setup by 0.76 ns before placement. Its layout cut keeps the
# per-tracker logic at the default data width and port count, with 8 home, 8 bridge
# write and 2 eviction trackers.
TOP_hn_tracker_8x8x2    = mkc_hn_tracker
PARAMS_hn_tracker_8x8x2 = HOME_TRACKERS 8 IO_WRITE_TRACKERS 8 EVICT_TRACKERS 2
LIST_hn_tracker_8x8x2   = rtl/mkc_home.f

# The whole home, at its default size for make synth and at the small size for the
# gate-level checks of make pnr.
TOP_home_default    = mkc_home
PARAMS_home_default = DATA_WIDTH 512 NUM_CPU_PORTS 4 HOME_TRACKERS 64 IO_WRITE_TRACKERS 64 \
	IO_WRITE_TAGS 64 EVICT_TRACKERS 4 SF_SETS 1024 SF_WAYS 8 NUM_SLICES 8
LIST_home_default   = rtl/mkc_home.f
MACROS_home_default = fakeram_256x64 fakeram7_128x64

TOP_home_small    = mkc_home
PARAMS_home_small = DATA_WIDTH 256 NUM_CPU_PORTS 1 HOME_TRACKERS 8 IO_WRITE_TRACKERS 8 \
	IO_WRITE_TAGS 8 EVICT_TRACKERS 1 SF_SETS 4 SF_WAYS 1 NUM_SLICES 1
LIST_home_small   = rtl/mkc_home.f
MACROS_home_small = fakeram_256x64 fakeram7_128x64

ifeq ($(TOP_$(CUT)),)
  $(error unknown CUT $(CUT))
endif

export DESIGN_NAME        = $(TOP_$(CUT))
export VERILOG_TOP_PARAMS = $(PARAMS_$(CUT))
ifneq ($(CUT),default)
  export FLOW_VARIANT = $(CUT)
endif

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# SOURCES
# The file list is relative to RTL_ROOT, which make synth points at its own copy of rtl/.
# Home cuts read the home's list.
export RTL_ROOT ?= $(abspath $(SYN_DIR)/..)
RTL_FILE_LIST   ?= $(RTL_ROOT)/$(or $(LIST_$(CUT)),rtl/mkc_iocu.f)
RTL_LIST_WORDS  := $(shell sed -e 's://.*$$::' $(RTL_FILE_LIST))

export VERILOG_FILES        = $(addprefix $(RTL_ROOT)/,$(filter %.sv %.v,$(RTL_LIST_WORDS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(RTL_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(RTL_LIST_WORDS))))
export VERILOG_DEFINES      = -DMKC_ASAP7_MACROS
export SDC_FILE             = $(SYN_DIR)/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
# FSM extraction is skipped. On the flattened design it stalled on index
# registers loaded from wide one-hot pickers (lookup_burst_q, for one).
export SYNTH_ARGS         = -noabc -nofsm
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE    :=

# RAM MACROS
# A cut with one-port RAMs names their macros in MACROS_<cut>.
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(foreach macro,$(MACROS_$(CUT)),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_64x64.lib \
                         $(LIB_DIR)/fakeregfile_128x64.lib \
                         $(foreach macro,$(MACROS_$(CUT)),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# LAYOUT
# The registers fan their per-stream settings out to every unit, the fabric port
# carries the full-line data of every channel, and the containment unit reads the
# stream and line address of every tracker, so their cuts have more pins than a 40%
# core has room for on its edge, and they get larger dies. The fabric port's 10,137
# pins need a perimeter of about 973 um, and the mixed containment cut's 4,945 pins
# about 475 um. The home's egress cut has 5,775 pins, which need about 554 um.
UTIL_default     = 40
UTIL_regs_default = 15
UTIL_fabric_port_default = 22
UTIL_containment_mixed = 30
UTIL_hn_egress_1port = 12
export CORE_UTILIZATION = $(or $(UTIL_$(CUT)),$(UTIL_default))
DENSITY_default = 0.60
DENSITY_fabric_port_default = 0.45
export PLACE_DENSITY    = $(or $(DENSITY_$(CUT)),$(DENSITY_default))

# The fabric port's pins go on two layers in each direction, one track apart, so
# its edge holds them at 22% and the clock tree stays short. On a die sized for
# one layer at two tracks (7%), the clock reached its receive registers so late
# that hold repair on their input paths ran out of buffers. At 25% and a density
# of 0.60 its cells packed against the pins of the read line addresses, and global
# routing overflowed there, so its cells are spread to 0.45.
PIN_LAYERS_fabric_port_default = 1
ifneq ($(PIN_LAYERS_$(CUT)),)
  export IO_PLACER_H    = M4 M6
  export IO_PLACER_V    = M5 M7
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Global routing of the fabric port left 8,322 overflows of 2.66 million track
# resources after 30 passes at 25%, near the pins of the read line addresses. Its
# global route is kept after 10 passes with that overflow, and detail routing, whose
# DRC count decides the result, has to clear it.
GRT_OVERFLOW_fabric_port_default = 1
ifneq ($(GRT_OVERFLOW_$(CUT)),)
  export GLOBAL_ROUTE_ARGS = -congestion_iterations 10 -congestion_report_iter_step 5 \
    -allow_congestion -verbose
endif

# The flow's metrics reports after each stage took over 40 minutes on the fabric
# port, most of it in the power report. They are not part of the result, which
# syn/layout.tcl and syn/layout_report.py judge.
SKIP_METRICS_fabric_port_default = 1
ifneq ($(SKIP_METRICS_$(CUT)),)
  export SKIP_REPORT_METRICS = 1
endif

# HOLD REPAIR
# The front end's write buffer address paths into the fakeregfile macros missed hold
# at the fast corner by 9 ps after routing, with the repair aimed at zero slack, because
# the macro clock pins sit later on the tree than the placement estimate. Its cut
# repairs hold to a margin of 20 ps in every repair step.
HOLD_MARGIN_frontend_small = 20
export HOLD_SLACK_MARGIN = $(or $(HOLD_MARGIN_$(CUT)),0)

# The data buffer writes its macros from its input ports through the SECDED encoder.
# The macro clock pins sit late on the clock tree, while the ports' minimum delay
# counts from the ideal edge, so about 1,450 macro data pins missed hold by up to
# 169 ps after the clock tree, and their repair needs more buffers than the 20% of
# the cut's cells that repair_timing allows by default. Its repair may add buffers
# up to 60% of the cut. The hold checks and port delays are unchanged.
HOLD_BUFFERS_hn_data_default = 60

# The fabric port registers the data of every receive channel straight from its
# ports, and on its 22% core those registers sit late on the clock tree. Their
# hold repair stopped at the default allowance with 9,142 buffers and -79 ps left.
HOLD_BUFFERS_fabric_port_default = 40

# The one-port egress cut registers the flit data of its TX channels from its ports
# on a 12% core, and its hold repair stopped with 5,504 buffers and -25 ps left.
HOLD_BUFFERS_hn_egress_1port = 40
ifneq ($(HOLD_BUFFERS_$(CUT)),)
  export HOLD_BUFFER_PERCENT  = $(HOLD_BUFFERS_$(CUT))
  export PRE_CTS_TCL          = $(SYN_DIR)/hold_repair.tcl
  export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_repair.tcl
endif
