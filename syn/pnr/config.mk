# OpenROAD flow settings for every block of make pnr, chosen by PNR_BLOCK

BLL_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
PNR_BLOCK ?= bll_pctl_curve

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_BLOCK)
export DESIGN_NICKNAME = $(PNR_BLOCK)

# Sources
export VERILOG_FILES = $(BLL_ROOT)/syn/bll_macros_bb.v \
	$(addprefix $(BLL_ROOT)/,$(shell grep -E '^rtl/' $(BLL_ROOT)/rtl/bll_rtl.f))
export VERILOG_INCLUDE_DIRS = $(BLL_ROOT)/rtl/include
export VERILOG_DEFINES = -D BLL_USE_MACROS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# The SDC sets its period through a variable, which the flow's own search of
# the file does not read
export SDC_FILE = $(BLL_ROOT)/syn/bll.sdc
export ABC_CLOCK_PERIOD_IN_PS = 2604

# RAM macros
# The fakeram7 and fakeregfile libraries have one timing view, which both
# corners use
MACRO_NAMES = fakeram7_2048x39 fakeram7_256x34 fakeram7_256x32 fakeram7_256x256 \
	fakeram7_64x256 fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export NUM_CORES ?= 3
# Hold repair aims 20 ps above zero, because the fast corner is only timed
# after detailed routing and a routed block came out at -2 ps. Some blocks
# aim lower (below), and a value from the environment wins over all of them.
HOLD_MARGIN = 20

# Per-corner slack and open nets, for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(BLL_ROOT)/syn/pnr/corners.tcl

# Blocks
# bll_pctl and bll_occring run unit by unit or at reduced sizes, because whole
# they are past 40,000 cells at srv sizes
ifeq ($(PNR_BLOCK),bll_occring)
export VERILOG_TOP_PARAMS = NUM_SLICES 4 PARTID_W 4
endif

# These blocks aim hold repair at zero. Most of their flop-to-flop paths
# without logic sit just above zero hold slack at the fast corner, because a
# flop's clock to output there only just covers the 50 ps clock uncertainty
# (with the earlier 391 ps input minimum, make pnr_hold counted 4,093
# endpoints below 20 ps in bll_pctl_curve, 3,414 in bll_tagpipe_wq and 2,843
# in bll_tagpipe_admit). With the 20 ps margin, repair after clock tree
# synthesis runs out of hold buffers on each of them (RSZ-0060 at 20% of the
# instances), on bll_tagpipe_compare at -39 ps after 1,915 buffers, on
# bll_regs at -42 ps after 4,702 buffers and on bll_egress at -124 ps after
# 5,360 buffers. bll_pctl_update has 517 endpoints
# fed straight from its inputs, which start at the 102 ps hand-over, and runs
# out at 20 ps and at zero.
ifneq ($(filter $(PNR_BLOCK),bll_pctl_curve bll_tagpipe_wq bll_tagpipe_admit bll_tagpipe_compare bll_regs bll_egress bll_pctl_update),)
HOLD_MARGIN = 0
endif

# These blocks aim hold repair at 10 ps. At 20 ps, repair after clock tree
# synthesis stalls on one endpoint fed from the inputs (busy_reg, -13 ps, and
# an over_guarantee_limit_reg, -150 ps) and runs out of hold buffers
# (RSZ-0060). At 10 ps bll_pctl_regs is repaired, while bll_occring still
# runs out.
ifneq ($(filter $(PNR_BLOCK),bll_pctl_regs bll_occring),)
HOLD_MARGIN = 10
endif
export HOLD_SLACK_MARGIN ?= $(HOLD_MARGIN)

# These blocks are placed at 50% utilization for a shorter clock tree. At 40%
# repair after clock tree synthesis ran out of hold buffers (RSZ-0060), in
# bll_pctl_curve at -52 ps on the slice words it takes straight from its
# inputs, in bll_tagpipe_admit at -79 ps after 3,774 buffers, in
# bll_tagpipe_wq at -86 ps after 3,056 buffers and in bll_tagpipe_compare at
# -39 ps after 1,915 buffers, in bll_regs at -42 ps after 4,702 buffers and
# in bll_egress at -124 ps after 5,360 buffers (all three at margin 20 ps).
# At 50% global routing of bll_regs stopped on congestion. bll_egress with
# the memory write IDs and the staged read ran out at -86 ps after 6,149
# buffers at 50% and at -66 ps after 6,124 at 60%, where it now runs.
ifneq ($(filter $(PNR_BLOCK),bll_pctl_curve bll_tagpipe_admit bll_tagpipe_compare bll_tagpipe_wq bll_regs),)
export CORE_UTILIZATION = 50
endif
ifeq ($(PNR_BLOCK),bll_egress)
export CORE_UTILIZATION = 60
endif

# One srv slice reduced to 256 KiB (256 sets of 16 ways)
ifeq ($(PNR_BLOCK),bll_slice)
export VERILOG_TOP_PARAMS = NUM_SLICES 8 SET_W 8 DATA_W 256 PARTID_W 5
endif

# Units of that slice, laid out one by one with the parameters the slice
# gives them
ifneq ($(filter $(PNR_BLOCK),bll_maint bll_umon bll_tagpipe),)
export VERILOG_TOP_PARAMS = SET_W 8 PARTID_W 5
endif

# bll_tagpipe comes to 155,639 cells, so its units are run one by one
ifneq ($(filter $(PNR_BLOCK),bll_tagpipe_admit bll_tagpipe_compare bll_tagpipe_scope bll_tagpipe_decide),)
export VERILOG_TOP_PARAMS = SET_W 8 PARTID_W 5
endif
ifeq ($(PNR_BLOCK),bll_tagpipe_rows)
export VERILOG_TOP_PARAMS = SET_W 8
endif

# bll_tagpipe_rows comes to 59,772 cells, most of them in its four bank write
# queues, so one write queue is run for all four
ifeq ($(PNR_BLOCK),bll_tagpipe_wq)
export VERILOG_TOP_PARAMS = SET_W 8
endif

# bll_regs keeps a configuration row and two instruction counts per PARTID,
# and the flow's synthesis gives 34,337 cells at 8 PARTIDs with 8 slices and
# 33,091 with 4 slices. It runs with 4 PARTIDs and the srv 8 slices (22,787
# cells). Its outputs into the slices that carry no PARTID row (cfg_apply,
# cfg_epoch, the cfg_rd_* and mt_* ports) come from the same flops and logic
# at any PARTID count, and cfg_shadow carries 4 of the 32 srv rows.
ifeq ($(PNR_BLOCK),bll_regs)
export VERILOG_TOP_PARAMS = NUM_SLICES 8 PARTID_W 2
endif

# bll_egress keeps a read and a write token bucket per PARTID, and the flow's
# synthesis gave 38,240 cells at 32 PARTIDs. It runs with 16 PARTIDs (28,985
# cells) and the other parameters of the srv slice.
ifeq ($(PNR_BLOCK),bll_egress)
export VERILOG_TOP_PARAMS = PARTID_W 4
endif

# bll_cfgstop keeps its counts per PARTID and has no units of its own to run
# apart. The flow's synthesis gives 67,931 cells at 32 PARTIDs and still
# 66,260 at 16, because its count rows then come to 4,096 bits, which it keeps
# in flops instead of a RAM. At 8 PARTIDs it gives 35,818.
ifeq ($(PNR_BLOCK),bll_cfgstop)
export VERILOG_TOP_PARAMS = NUM_SLICES 8 SET_W 8 PARTID_W 3
endif
