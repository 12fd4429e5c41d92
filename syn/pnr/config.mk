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

# Hold buffers
# The platform leaves out every cell of less than unit drive, and with them
# its hold buffers HB1xp67 to HB4xp67. The hook lets these four through for
# clock tree synthesis and global routing, where hold is repaired, and raises
# the count of buffers at which repair stops (the hook gives the reason).
export BLL_HOLD_BUFFER_PERCENT = 60
export PRE_CTS_TCL = $(BLL_ROOT)/syn/pnr/hold_cells.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BLL_ROOT)/syn/pnr/hold_cells.tcl

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export NUM_CORES ?= 3
# Hold repair aims 20 ps above zero, because the fast corner is only timed
# after detailed routing and a routed block came out at -2 ps. A value from
# the environment wins.
export HOLD_SLACK_MARGIN ?= 20

# Per-corner slack and open nets, for syn/pnr_report.py
export POST_FINAL_REPORT_TCL = $(BLL_ROOT)/syn/pnr/corners.tcl

# Blocks
# bll_pctl and bll_occring run unit by unit or at reduced sizes, because whole
# they are past 40,000 cells at srv sizes
ifeq ($(PNR_BLOCK),bll_occring)
export VERILOG_TOP_PARAMS = NUM_SLICES 4 PARTID_W 4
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

# The slice builds bll_mshr_alloc, bll_mshr_wait, bll_mshr_wbb_data,
# bll_mshr_fq and bll_occring_pick with their defaults, so they run without
# parameters

# bll_mshr_table comes to 52,480 cells with its 64 MSHRs. It runs with 32
# MSHRs (33,887 cells) beside the full pool of 72 line buffers and the fill
# queue.
ifeq ($(PNR_BLOCK),bll_mshr_table)
export VERILOG_TOP_PARAMS = NUM_MSHR 32
endif

# bll_mshr_wbb keeps the line address of each of its 96 write records in
# flops, and the flow's synthesis builds that array as 128 rows of 34 bits,
# past its limit of 4,096 bits for a memory. With the limit raised it comes to
# 119,714 cells, and with 64 records to 81,865. It runs with 16 records
# (36,323 cells) and all 32 buffer entries.
ifeq ($(PNR_BLOCK),bll_mshr_wbb)
export VERILOG_TOP_PARAMS = NUM_WREC 16
endif

# No parameter brings bll_mshr_lb or bll_umon below 40,000 cells. The 72 line
# buffers of bll_mshr_lb and their 8 targets each are fixed in the RTL, and
# the flow refuses its byte masks (72 rows of 64 bits) at any DATA_W. With the
# memory limit raised it comes to 104,190 cells, and to 110,201 at DATA_W 128.
# bll_umon has eight monitors of 18 counters whatever its parameters, and
# comes to 67,701 cells, and to 71,634 at SET_W 5 PARTID_W 2.

# bll_tagpipe comes to 155,639 cells, so its units are run one by one
ifneq ($(filter $(PNR_BLOCK),bll_tagpipe_admit bll_tagpipe_compare bll_tagpipe_scope bll_tagpipe_decide),)
export VERILOG_TOP_PARAMS = SET_W 8 PARTID_W 5
endif
ifeq ($(PNR_BLOCK),bll_tagpipe_rows)
export VERILOG_TOP_PARAMS = SET_W 8
endif

# bll_tagpipe_rows comes to 59,772 cells, most of them in its four bank write
# queues, so one write queue is run for all four. A smaller SET_W leaves the
# queues' rows as wide as before (59,260 cells at SET_W 4).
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

# Ingress and data units of the slice. bll_ingress_idtab, bll_ingress_decode,
# bll_ingress_step, bll_ingress_cap, bll_ingress_pick, bll_ingress_partids,
# bll_ingress_write, bll_data_slots, bll_data_codec and bll_data_seq run at
# their defaults, which are what the slice gives them. Where a unit has
# several instances, the widest one is run.
ifeq ($(PNR_BLOCK),bll_data_merge)
export VERILOG_TOP_PARAMS = WIDTH 55
endif
ifeq ($(PNR_BLOCK),bll_data_keys)
export VERILOG_TOP_PARAMS = KEY_W 10
endif
ifeq ($(PNR_BLOCK),bll_data_results)
export VERILOG_TOP_PARAMS = ERR_W 55 IOP_W 46 WRES_W 23
endif
