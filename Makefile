# Banihal-LLC build entry points

VARIANT ?= srv
TOP ?= bll_top
TESTS ?=
SEED ?= 1
BUILD_DIR ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)

ifeq ($(filter $(VARIANT),srv edge),)
$(error VARIANT must be srv or edge)
endif

# Variant parameters come from the shared definitions
DEFS := rtl/include/bll_defs.vh
VARIANT_KEY := $(if $(filter srv,$(VARIANT)),SRV,EDGE)
define_value = $(shell awk '$$2 == "BLL_$(VARIANT_KEY)_$(1)" { print $$3 }' $(DEFS))
TOP_PARAMS := NUM_SLICES=$(call define_value,NUM_SLICES) \
	SET_W=$(call define_value,SET_W) \
	DATA_W=$(call define_value,DATA_W) \
	PARTID_W=$(call define_value,PARTID_W) \
	HAS_PCTL=$(call define_value,HAS_PCTL) \
	NUM_WREC=$(call define_value,NUM_WREC)

RTL_LIST := rtl/bll_rtl.f
SVA_LIST := rtl/bll_sva.f
RTL_FILES = $(shell grep -E '^rtl/' $(RTL_LIST))
TOP_PRESENT = $(shell grep -lE '^\s*module\s+$(TOP)\b' $(RTL_FILES) /dev/null)
TOP_UNLISTED = $(if $(TOP_PRESENT),,$(wildcard rtl/core/$(TOP).v))

LIB_MODULES := bll_ram_sp bll_ram_1r1w bll_fifo bll_skid bll_rr_arb bll_secded_enc bll_secded_dec

# Library shapes for elab, chosen to reach every macro tiling branch
ELAB_LIB := \
	bll_ram_sp:DEPTH=64,WIDTH=32 \
	bll_ram_sp:DEPTH=2048,WIDTH=38 \
	bll_ram_sp:DEPTH=512,WIDTH=144 \
	bll_ram_sp:DEPTH=100,WIDTH=256 \
	bll_ram_1r1w:DEPTH=32,WIDTH=64 \
	bll_ram_1r1w:DEPTH=128,WIDTH=72 \
	bll_ram_1r1w:DEPTH=48,WIDTH=100 \
	bll_fifo:DEPTH=5,WIDTH=8 \
	bll_fifo:DEPTH=8,WIDTH=8 \
	bll_skid:WIDTH=8 \
	bll_rr_arb:N=1 \
	bll_rr_arb:N=5 \
	bll_secded_enc:DATA_W=31 \
	bll_secded_dec:DATA_W=31 \
	bll_secded_enc:DATA_W=64 \
	bll_secded_dec:DATA_W=64

VERILATOR_LINT := verilator --lint-only --quiet -Wall -f $(RTL_LIST) -f $(SVA_LIST)
SLANG_LINT := slang -q -Werror -f $(RTL_LIST) -f $(SVA_LIST)

.PHONY: lint test elab coverage model formal mutants synth

lint:
	@set -e; \
	if [ -n "$(TOP_UNLISTED)" ]; then echo "ERROR: $(TOP_UNLISTED) is not in $(RTL_LIST)"; exit 1; fi; \
	if [ -n "$(TOP_PRESENT)" ]; then \
	  echo "lint $(TOP) ($(VARIANT))"; \
	  $(VERILATOR_LINT) --top-module $(TOP) $(addprefix -G,$(TOP_PARAMS)); \
	  $(SLANG_LINT) --top $(TOP) $(addprefix -G ,$(TOP_PARAMS)); \
	else \
	  echo "NOTE: $(TOP) is not in $(RTL_LIST) yet, linting library modules only"; \
	fi; \
	for module in $(LIB_MODULES); do \
	  echo "lint $$module"; \
	  $(VERILATOR_LINT) --top-module $$module; \
	  $(SLANG_LINT) --top $$module; \
	done

elab:
	@set -e; \
	if [ -n "$(TOP_UNLISTED)" ]; then echo "ERROR: $(TOP_UNLISTED) is not in $(RTL_LIST)"; exit 1; fi; \
	mkdir -p $(BUILD_DIR)/elab; \
	files="-f $(RTL_LIST)"; \
	if [ -n "$(TOP_PRESENT)" ]; then \
	  echo "elab $(TOP) ($(VARIANT))"; \
	  ELAB_TOP=$(TOP) ELAB_PARAMS="$(TOP_PARAMS)" ELAB_FILES="$$files" \
	    yosys -q -l $(BUILD_DIR)/elab/$(TOP)_$(VARIANT).log -c syn/elab.tcl > /dev/null; \
	else \
	  echo "NOTE: $(TOP) is not in $(RTL_LIST) yet, elaborating library modules only"; \
	fi; \
	for shape in $(ELAB_LIB); do \
	  module=$${shape%%:*}; params=$$(echo $${shape#*:} | tr , ' '); \
	  echo "elab $$module $$params"; \
	  ELAB_TOP=$$module ELAB_PARAMS="$$params" ELAB_FILES="$$files" \
	    yosys -q -l $(BUILD_DIR)/elab/$$module.log -c syn/elab.tcl > /dev/null; \
	done

# Without TESTS, make test runs the variant's share of the CI suite
# (dv/ci_tests.txt) and make regress runs every test of both variants
test:
	$(PYTHON) scripts/run_tests.py --variant $(VARIANT) --tests "$(TESTS)" --seed $(SEED) --jobs $(JOBS) --build-dir $(BUILD_DIR)/sim

# The srv run of test_epoch_apply_wait took 5,262 s on a loaded machine
REGRESS_TIMEOUT ?= 7200

.PHONY: regress
regress:
	$(PYTHON) scripts/run_tests.py --variant srv,edge --suite full --seed $(SEED) --jobs $(JOBS) \
	  --timeout $(REGRESS_TIMEOUT) --build-dir $(BUILD_DIR)/regress

# Coverage builds carry the line and branch counters, so they live apart from
# the test builds (CI runs its tests on them instead). A variant whose suite is
# missing, or older than a file in rtl/ or dv/, runs first, and the merge then
# reports both variants. The merge fails on missing or unreadable data.
COVERAGE_DIR = $(BUILD_DIR)/cov

coverage:
	@set -e; stale=""; \
	for variant in srv edge; do \
	  record=$(COVERAGE_DIR)/$$variant.runs.json; \
	  if [ ! -f $$record ] || [ -n "$$(find rtl dv -newer $$record -type f ! -name '*.pyc' ! -name 'coverage_*.txt' -print -quit)" ]; then \
	    stale="$$stale,$$variant"; \
	  fi; \
	done; \
	if [ -n "$$stale" ]; then \
	  echo "coverage: running the suite of $${stale#,} first"; \
	  $(PYTHON) scripts/run_tests.py --coverage --variant $${stale#,} --seed $(SEED) --jobs $(JOBS) \
	    --build-dir $(COVERAGE_DIR) || echo "coverage: some tests failed, see make test"; \
	fi; \
	$(PYTHON) scripts/coverage.py --build-dir $(COVERAGE_DIR) --out $(BUILD_DIR)/coverage

# Every model runs as written, and then once for each setting below
# (model:CONSTANT=value,CONSTANT=value). The tagpipe model checks the
# interlock that is built and the shared-read one, and the message model
# checks one ID of three requests for the per-ID order.
PROTOCOL_ORDER := NUM_IDS=1,NUM_SEQ=3,RESIDENT=1
MODEL_SETTINGS := bll_tagpipe:SHARED_READS=1 bll_protocol:$(PROTOCOL_ORDER)

# Each of these settings must fail with the error given last (words joined
# by underscores), which shows that the check still finds the case its rule
# fixes. A clean run or another error fails the target.
MODEL_FAILURES := bll_protocol:$(PROTOCOL_ORDER),FIX_BLOCKED_ALL=0:writes_of_one_ID_took_effect_out_of_AW_order

model:
	@set -e; models="$(wildcard model/*.m)"; \
	if [ -z "$$models" ]; then echo "ERROR: no Murphi model in model/"; exit 1; fi; \
	mkdir -p $(BUILD_DIR)/model; \
	build() { \
	  rumur --output $(BUILD_DIR)/model/$$1.c $$2; \
	  cc -O2 -mcx16 -o $(BUILD_DIR)/model/$$1 $(BUILD_DIR)/model/$$1.c -lpthread; \
	}; \
	variant() { \
	  name=$${1%%:*}; assigns=$${1#*:}; \
	  variant=$(BUILD_DIR)/model/$${name}_$$(echo $$assigns | tr -d = | tr , _); \
	  cp model/$$name.m $$variant.m; \
	  for assign in $$(echo $$assigns | tr , ' '); do \
	    constant=$${assign%%=*}; value=$${assign#*=}; \
	    cp $$variant.m $$variant.old; \
	    sed -E "s/^( *$$constant:) *[0-9]+;/\1 $$value;/" $$variant.old > $$variant.m; \
	    if cmp -s $$variant.old $$variant.m; then \
	      echo "ERROR: $$name:$$assign changes nothing in model/$$name.m"; exit 1; \
	    fi; \
	  done; \
	}; \
	for source in $$models; do \
	  name=$$(basename $$source .m); \
	  echo "model $$name"; \
	  build $$name $$source; \
	  $(BUILD_DIR)/model/$$name; \
	done; \
	for setting in $(MODEL_SETTINGS); do \
	  variant $$setting; \
	  echo "model $$setting"; \
	  build $$(basename $$variant) $$variant.m; \
	  $$variant; \
	done; \
	for setting in $(MODEL_FAILURES); do \
	  expected=$$(echo $${setting##*:} | tr _ ' '); \
	  variant $${setting%:*}; \
	  echo "model $${setting%:*}, expecting: $$expected"; \
	  build $$(basename $$variant) $$variant.m; \
	  if $$variant > $$variant.log 2>&1; then \
	    echo "ERROR: $${setting%:*} ran clean, expected: $$expected"; exit 1; \
	  fi; \
	  if ! grep -qF "$$expected" $$variant.log; then \
	    tail -n 20 $$variant.log; \
	    echo "ERROR: $${setting%:*} did not fail with: $$expected"; exit 1; \
	  fi; \
	  grep -F "$$expected" $$variant.log; \
	  grep -A 2 "^State Space Explored" $$variant.log | tail -n 1; \
	done

# SymbiYosys proofs in dv/formal. Every task of every job runs, and anything
# but PASS (a failed, undecided or timed-out proof, or an unreached cover)
# fails the target.
FORMAL_JOBS := $(wildcard dv/formal/*.sby)
FORMAL_TIMEOUT ?= 600

formal:
	@test -n "$(FORMAL_JOBS)" || { echo "ERROR: no .sby job in dv/formal"; exit 1; }; \
	command -v sby > /dev/null || { echo "ERROR: sby is not on PATH"; exit 1; }; \
	mkdir -p $(BUILD_DIR)/formal; out=$(abspath $(BUILD_DIR))/formal; failed=0; \
	for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  tasks=$$(sed -n '/^\[tasks\]/,/^\[options\]/p' $$job | grep -v '^\[' | grep .); \
	  test -n "$$tasks" || { echo "FAIL   $$name has no tasks"; failed=1; }; \
	  for task in $$tasks; do \
	    start=$$(date +%s); \
	    ( cd dv/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	      sby -f -j1 --prefix $$out/$$name $$name.sby $$task ) > $$out/$${name}_$$task.log 2>&1; \
	    code=$$?; seconds=$$(( $$(date +%s) - start )); \
	    if [ $$code -eq 0 ] && grep -q "DONE (PASS" $$out/$${name}_$$task.log; then \
	      echo "PASS   $$name $$task ($$seconds s)"; \
	    else \
	      echo "FAIL   $$name $$task ($$seconds s, exit $$code), see $$out/$${name}_$$task.log"; failed=1; \
	    fi; \
	  done; \
	done; \
	exit $$failed

mutants:
	@test -f scripts/mutants.py || { echo "ERROR: scripts/mutants.py does not exist"; exit 1; }
	VARIANT=$(VARIANT) $(PYTHON) scripts/mutants.py run --variant $(VARIANT) --seed $(SEED) $(if $(IDS),--ids $(IDS))

# Synthesis to ASAP7 and slow-corner timing at 384 MHz, outside CI. A slice,
# the register block and the partition controller are synthesized apart,
# because bll_top only wires NUM_SLICES slices and one of each of the others
# together. SYNTH_TOPS can name one unit instead (make synth SYNTH_TOPS=bll_mshr).
# SYNTH_EXTRA_SDC can name a further SDC file that OpenSTA reads after
# syn/bll.sdc, for example late input delays on a unit's ports.
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_SEQ_LIB := $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
# ABC refuses a first library that holds only buffers and inverters, so
# INVBUF must not come first
SYNTH_CELL_LIBS := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
	SIMPLE_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS = $(wildcard $(SYNTH_LIB_DIR)/fakeram7_*.lib $(SYNTH_LIB_DIR)/fakeregfile_*.lib)
SYNTH_DIR = $(BUILD_DIR)/synth
SYNTH_SLICE_PARAMS = $(filter-out HAS_PCTL=%,$(TOP_PARAMS))
SYNTH_PCTL_PARAMS = $(filter NUM_SLICES=% PARTID_W=%,$(TOP_PARAMS))
SYNTH_HAS_PCTL := $(filter HAS_PCTL=1,$(TOP_PARAMS))
SYNTH_TOPS ?= bll_slice bll_regs $(if $(SYNTH_HAS_PCTL),bll_pctl)

# SYNTH_TOPS=bll_top builds the smallest top that the RTL takes, whatever
# VARIANT says, as one flat netlist for the netlist checks. That is one edge
# slice. The 31-bit tag entry holds the tag and the owner PARTID exactly, so
# SET_W must be PARTID_W + 6, and the monitors' sampled sets need SET_W of at
# least 10.
GATE_TOP_PARAMS := NUM_SLICES=1 SET_W=10 DATA_W=128 PARTID_W=4 HAS_PCTL=0 NUM_WREC=64

synth:
	@set -e; \
	for lib in $(SYNTH_SEQ_LIB) $(SYNTH_CELL_LIBS); do \
	  test -f $$lib || { echo "ERROR: $$lib not found, FLOW_HOME must point to the OpenROAD flow"; exit 1; }; \
	done; \
	test -n "$(SYNTH_MACRO_LIBS)" || { echo "ERROR: no fakeram7 or fakeregfile library in $(SYNTH_LIB_DIR)"; exit 1; }; \
	if [ -z "$(SYNTH_HAS_PCTL)" ] && echo " $(SYNTH_TOPS) " | grep -q ' bll_pctl '; then \
	  echo "ERROR: the $(VARIANT) variant has no bll_pctl"; exit 1; \
	fi; \
	mkdir -p $(SYNTH_DIR); \
	scratch=$$(mktemp -d "$${TMPDIR:-/tmp}/bll_synth.XXXXXX"); trap 'rm -rf $$scratch' EXIT; \
	export SYNTH_PERIOD_PS=2604 SYNTH_SEQ_LIB="$(SYNTH_SEQ_LIB)" SYNTH_LIBS="$(SYNTH_CELL_LIBS)" \
	  SYNTH_MACRO_LIBS="$(SYNTH_MACRO_LIBS)"; \
	pids=""; outputs=""; \
	for top in $(SYNTH_TOPS); do \
	  params="$(TOP_PARAMS)"; size=$(VARIANT); flatten=0; \
	  if [ $$top = bll_slice ]; then params="$(SYNTH_SLICE_PARAMS)"; fi; \
	  if [ $$top = bll_pctl ]; then params="$(SYNTH_PCTL_PARAMS)"; fi; \
	  if [ $$top = bll_top ]; then params="$(GATE_TOP_PARAMS)"; size=min; flatten=1; fi; \
	  out=$(SYNTH_DIR)/$${top}_$$size; outputs="$$outputs $$out"; \
	  rm -f $$out.*; mkdir -p $$scratch/$$top; \
	  echo "synth $$top ($$size)"; \
	  ( SYNTH_TOP=$$top SYNTH_PARAMS="$$params" SYNTH_OUT=$$out TMPDIR=$$scratch/$$top \
	      yosys -q -l $$out.yosys.log -c syn/synth.tcl > /dev/null && \
	    if [ $$flatten = 1 ]; then \
	      mv $$out.v $$out.hier.v && \
	      SYNTH_TOP=$$top SYNTH_OUT=$$out yosys -q -l $$out.flatten.log -c dv/gate/flatten.tcl > /dev/null; \
	    fi && \
	    SYNTH_TOP=$$top SYNTH_OUT=$$out sta -no_init -exit syn/sta.tcl > $$out.sta.log 2>&1 ) & \
	  pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || { echo "ERROR: synthesis or timing failed, see $(SYNTH_DIR)"; exit 1; }; done; \
	$(PYTHON) syn/summary.py $$outputs

# Layout with the OpenROAD flow on ASAP7, outside CI. One config and the
# synthesis SDC serve every block, and the config gives each block that runs
# at reduced size or as a unit its parameters and the reason. PNR_BLOCKS_LARGE
# run one at a time, beside PNR_JOBS - 1 runs of PNR_BLOCKS_SMALL, so that the
# machine holds them (24 GB). Every block is run, even after one has failed
# (a block's target does not fail), and the report then fails on every block
# without a clean routed layout.
PNR_BLOCKS_LARGE ?= bll_cfgstop bll_occring bll_egress bll_tagpipe_decide bll_pctl_curve bll_regs \
	bll_ingress_write bll_mshr_table bll_mshr_wbb
PNR_BLOCKS_SMALL ?= bll_tagpipe_admit bll_tagpipe_wq bll_pctl_plan bll_stash bll_tagpipe_compare \
	bll_pctl_regs bll_pctl_score bll_mshr_fq bll_pctl_update bll_tagpipe_scope bll_pctl_mul \
	bll_pctl_div bll_maint bll_mshr_alloc bll_ingress_partids bll_mshr_wait bll_ingress_idtab \
	bll_ingress_cap bll_data_slots bll_mshr_wbb_data bll_data_codec bll_data_results \
	bll_occring_pick bll_ingress_pick bll_data_keys bll_data_merge bll_data_seq \
	bll_ingress_decode bll_ingress_step
PNR_BLOCKS ?= $(PNR_BLOCKS_LARGE) $(PNR_BLOCKS_SMALL)
PNR_JOBS ?= 2
PNR_CORES ?= $(shell n=$$(( $$(nproc) / $(PNR_JOBS) )); [ $$n -ge 1 ] && echo $$n || echo 1)
PNR_DIR = $(BUILD_DIR)/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_SERIAL = $(filter $(PNR_BLOCKS_LARGE),$(PNR_BLOCKS))
PNR_FLOW = TMPDIR=/tmp NUM_CORES=$(PNR_CORES) env -u MAKEFLAGS -u MAKELEVEL make -C $(PNR_DIR)/$(1) \
	-f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) \
	BLL_ROOT=$(CURDIR) PNR_BLOCK=$(1)

.PHONY: pnr pnr_blocks
pnr:
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "ERROR: FLOW_HOME must point to the OpenROAD flow"; exit 1; }
	@status=0; \
	$(MAKE) --no-print-directory -j$(PNR_JOBS) PNR_CHAIN=1 pnr_blocks || status=1; \
	$(PYTHON) syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_BLOCKS)) || status=1; \
	exit $$status

pnr_blocks: $(addprefix pnr-,$(PNR_BLOCKS))

# Within make pnr, each large block waits for the one before it
ifeq ($(PNR_CHAIN),1)
PNR_SERIAL_PAIRS = $(join $(addsuffix :,$(wordlist 2,$(words $(PNR_SERIAL)),$(PNR_SERIAL))), \
	$(filter-out $(lastword $(PNR_SERIAL)),$(PNR_SERIAL)))
$(foreach pair,$(PNR_SERIAL_PAIRS),$(eval \
pnr-$(firstword $(subst :, ,$(pair))): | pnr-$(lastword $(subst :, ,$(pair)))))
endif

.PHONY: $(addprefix pnr-,$(PNR_BLOCKS))
$(addprefix pnr-,$(PNR_BLOCKS)): pnr-%:
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr $* started $$(date +%H:%M)"
	@$(call PNR_FLOW,$*) > $(PNR_DIR)/$*/flow.log 2>&1 \
	  && echo "pnr $* finished $$(date +%H:%M)" \
	  || echo "ERROR: the flow stopped on $*, see $(PNR_DIR)/$*/flow.log"

# Cells, area and slack per corner after global routing, from the folders of
# make pnr, for a run that was stopped later in the flow
.PHONY: pnr_grt
pnr_grt:
	@set -e; \
	for block in $(PNR_BLOCKS); do \
	  test -f $(PNR_DIR)/$$block/results/asap7/$$block/base/5_1_grt.odb || { echo "ERROR: $$block has no global route in $(PNR_DIR)"; exit 1; }; \
	  echo "pnr_grt $$block"; \
	  TMPDIR=/tmp env -u MAKEFLAGS -u MAKELEVEL make -s -C $(PNR_DIR)/$$block -f $(FLOW_HOME)/Makefile \
	    FLOW_HOME=$(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) BLL_ROOT=$(CURDIR) PNR_BLOCK=$$block \
	    RUN_SCRIPT=$(CURDIR)/syn/pnr/grt_figures.tcl RUN_LOG_NAME_STEM=grt_figures run > $(PNR_DIR)/$$block/grt.log 2>&1 \
	    || { echo "ERROR: see $(PNR_DIR)/$$block/grt.log"; exit 1; }; \
	  grep '^grt ' $(PNR_DIR)/$$block/grt.log | sed "s/^grt /$$block /"; \
	  test $$(grep -c '^grt ' $(PNR_DIR)/$$block/grt.log) -eq 6 || { echo "ERROR: figures missing in $(PNR_DIR)/$$block/grt.log"; exit 1; }; \
	done

# Hold and setup of the ring path from one routed bll_occring stop to the
# next, with the earliest and latest ring_out_* arrivals of each corner as the
# ring_in_* delays
.PHONY: pnr_ring
pnr_ring:
	@set -e; \
	dir=$(PNR_DIR)/bll_occring; \
	test -f $$dir/results/asap7/bll_occring/base/6_final.odb || { echo "ERROR: bll_occring has no routed layout in $(PNR_DIR)"; exit 1; }; \
	status=0; \
	TMPDIR=/tmp env -u MAKEFLAGS -u MAKELEVEL make -s -C $$dir -f $(FLOW_HOME)/Makefile \
	  FLOW_HOME=$(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) BLL_ROOT=$(CURDIR) PNR_BLOCK=bll_occring \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr/ring_timing.tcl RUN_LOG_NAME_STEM=ring_timing run > $$dir/ring.log 2>&1 || status=1; \
	grep '^ring' $$dir/ring.log || true; \
	test $$status -eq 0 || { echo "ERROR: see $$dir/ring.log"; exit 1; }; \
	test $$(grep -c '^ring ' $$dir/ring.log) -eq 2 || { echo "ERROR: figures missing in $$dir/ring.log"; exit 1; }

# The same figures after clock tree synthesis, with parasitics estimated from
# placement, for a run that stopped in global routing
.PHONY: pnr_cts
pnr_cts:
	@set -e; \
	for block in $(PNR_BLOCKS); do \
	  test -f $(PNR_DIR)/$$block/results/asap7/$$block/base/4_cts.odb || { echo "ERROR: $$block has no clock tree in $(PNR_DIR)"; exit 1; }; \
	  echo "pnr_cts $$block"; \
	  TMPDIR=/tmp BLL_STAGE=cts env -u MAKEFLAGS -u MAKELEVEL make -s -C $(PNR_DIR)/$$block -f $(FLOW_HOME)/Makefile \
	    FLOW_HOME=$(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) BLL_ROOT=$(CURDIR) PNR_BLOCK=$$block \
	    RUN_SCRIPT=$(CURDIR)/syn/pnr/grt_figures.tcl RUN_LOG_NAME_STEM=cts_figures run > $(PNR_DIR)/$$block/cts.log 2>&1 \
	    || { echo "ERROR: see $(PNR_DIR)/$$block/cts.log"; exit 1; }; \
	  grep '^cts ' $(PNR_DIR)/$$block/cts.log | sed "s/^cts /$$block /"; \
	  test $$(grep -c '^cts ' $(PNR_DIR)/$$block/cts.log) -eq 6 || { echo "ERROR: figures missing in $(PNR_DIR)/$$block/cts.log"; exit 1; }; \
	done

# Worst hold slack of a routed block's outputs per corner, and of each port
# named in PNR_PORTS (make pnr_out_hold PNR_BLOCKS=bll_regs PNR_PORTS="cfg_apply cfg_epoch").
# PNR_STAGE=cts times the clock tree stage instead, with parasitics estimated
# from placement.
PNR_PORTS ?=
PNR_STAGE ?= final
PNR_STAGE_ODB = $(if $(filter cts,$(PNR_STAGE)),4_cts.odb,6_final.odb)
.PHONY: pnr_out_hold
pnr_out_hold:
	@set -e; \
	for block in $(PNR_BLOCKS); do \
	  test -f $(PNR_DIR)/$$block/results/asap7/$$block/base/$(PNR_STAGE_ODB) || { echo "ERROR: $$block has no $(PNR_STAGE_ODB) in $(PNR_DIR)"; exit 1; }; \
	  echo "pnr_out_hold $$block $(PNR_STAGE)"; \
	  TMPDIR=/tmp PNR_PORTS="$(PNR_PORTS)" BLL_STAGE=$(PNR_STAGE) env -u MAKEFLAGS -u MAKELEVEL make -s -C $(PNR_DIR)/$$block -f $(FLOW_HOME)/Makefile \
	    FLOW_HOME=$(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) BLL_ROOT=$(CURDIR) PNR_BLOCK=$$block \
	    RUN_SCRIPT=$(CURDIR)/syn/pnr/output_hold.tcl RUN_LOG_NAME_STEM=output_hold run > $(PNR_DIR)/$$block/out_hold.log 2>&1 \
	    || { echo "ERROR: see $(PNR_DIR)/$$block/out_hold.log"; exit 1; }; \
	  grep '^out_hold' $(PNR_DIR)/$$block/out_hold.log | sed "s/^/$$block /"; \
	  test $$(grep -c '^out_hold ' $(PNR_DIR)/$$block/out_hold.log) -eq 2 || { echo "ERROR: figures missing in $(PNR_DIR)/$$block/out_hold.log"; exit 1; }; \
	  test $$(grep -c '^out_hold_port ' $(PNR_DIR)/$$block/out_hold.log) -eq $$((2 * $(words $(PNR_PORTS)))) || { echo "ERROR: port figures missing in $(PNR_DIR)/$$block/out_hold.log"; exit 1; }; \
	done

# Endpoints per corner below 0, 2 and 20 ps of hold slack on the flow's
# synthesized netlist with ideal clocks, from the folders of make pnr
.PHONY: pnr_hold
pnr_hold:
	@set -e; \
	for block in $(PNR_BLOCKS); do \
	  test -f $(PNR_DIR)/$$block/results/asap7/$$block/base/1_synth.odb || { echo "ERROR: $$block has no synthesized netlist in $(PNR_DIR)"; exit 1; }; \
	  echo "pnr_hold $$block"; \
	  TMPDIR=/tmp env -u MAKEFLAGS -u MAKELEVEL make -s -C $(PNR_DIR)/$$block -f $(FLOW_HOME)/Makefile \
	    FLOW_HOME=$(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) BLL_ROOT=$(CURDIR) PNR_BLOCK=$$block \
	    RUN_SCRIPT=$(CURDIR)/syn/pnr/hold_census.tcl RUN_LOG_NAME_STEM=hold_census run > $(PNR_DIR)/$$block/hold.log 2>&1 \
	    || { echo "ERROR: see $(PNR_DIR)/$$block/hold.log"; exit 1; }; \
	  grep '^hold ' $(PNR_DIR)/$$block/hold.log | sed "s/^hold /$$block /"; \
	  test $$(grep -c '^hold ' $(PNR_DIR)/$$block/hold.log) -eq 6 || { echo "ERROR: figures missing in $(PNR_DIR)/$$block/hold.log"; exit 1; }; \
	done

# Reset from X of a synthesized netlist in Icarus with the platform's cell
# models, outside CI. The netlist comes from make synth, and dv/gate holds the
# macro models and the testbenches (make gate VARIANT=srv GATE_TOP=bll_pctl).
# GATE_TOP=bll_top takes the netlist of make synth SYNTH_TOPS=bll_top and runs
# its testbench a second time without reset, which must fail.
GATE_TOP ?= bll_pctl
GATE_DIR = $(BUILD_DIR)/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_IS_TOP = $(filter bll_top,$(GATE_TOP))
GATE_NETLIST = $(SYNTH_DIR)/$(GATE_TOP)_$(if $(GATE_IS_TOP),min,$(VARIANT)).v
GATE_TB_PARAMS = $(if $(GATE_IS_TOP),$(addprefix -P$(GATE_TOP)_reset_tb.,$(GATE_TOP_PARAMS)))
GATE_CELLS = $(wildcard $(GATE_CELL_DIR)/*RVT*.v)

.PHONY: gate
gate:
	@set -e; \
	test -f $(GATE_NETLIST) || { echo "ERROR: $(GATE_NETLIST) not found, run make synth SYNTH_TOPS=$(GATE_TOP) first"; exit 1; }; \
	test -f dv/gate/$(GATE_TOP)_reset_tb.v || { echo "ERROR: no reset testbench for $(GATE_TOP) in dv/gate"; exit 1; }; \
	test -n "$(GATE_CELLS)" -a -f $(GATE_CELL_DIR)/empty.v || { echo "ERROR: no ASAP7 cell models in $(GATE_CELL_DIR)"; exit 1; }; \
	mkdir -p $(GATE_DIR); log=$(GATE_DIR)/$(GATE_TOP); \
	echo "gate $(GATE_TOP) ($(notdir $(GATE_NETLIST)))"; \
	start=$$(date +%s); \
	iverilog -g2005 -o $$log.vvp -s $(GATE_TOP)_reset_tb $(GATE_TB_PARAMS) dv/gate/$(GATE_TOP)_reset_tb.v \
	  dv/gate/bll_macro_models.v $(GATE_NETLIST) $(GATE_CELLS) $(GATE_CELL_DIR)/empty.v > $$log.build.log 2>&1 \
	  || { cat $$log.build.log; exit 1; }; \
	echo "build $$(( $$(date +%s) - start )) s"; start=$$(date +%s); \
	vvp -n $$log.vvp > $$log.log 2>&1 || { cat $$log.log; exit 1; }; \
	grep '^PASS' $$log.log || { cat $$log.log; exit 1; }; \
	echo "run $$(( $$(date +%s) - start )) s"; \
	if [ -n "$(GATE_IS_TOP)" ]; then \
	  start=$$(date +%s); \
	  vvp -n $$log.vvp +skip_reset > $$log.no_reset.log 2>&1 && { cat $$log.no_reset.log; echo "ERROR: the check passed without reset"; exit 1; }; \
	  grep '^FAIL' $$log.no_reset.log || { cat $$log.no_reset.log; echo "ERROR: the run without reset did not fail on X"; exit 1; }; \
	  echo "run without reset $$(( $$(date +%s) - start )) s"; \
	fi

# Top-level test on the bll_top netlist in Icarus with cocotb, outside CI.
# GATE_RTL=1 runs the same test on the RTL at the netlist size.
GATE_RTL ?=

.PHONY: gate_test
gate_test:
	@set -e; \
	if [ -n "$(GATE_RTL)" ]; then \
	  echo "gate_test bll_top RTL ($(GATE_TOP_PARAMS))"; \
	  $(PYTHON) dv/gate/run_netlist_test.py --params "$(GATE_TOP_PARAMS)" --seed $(SEED) \
	    --build-dir $(GATE_DIR)/test_rtl; \
	else \
	  netlist=$(SYNTH_DIR)/bll_top_min.v; \
	  test -f $$netlist || { echo "ERROR: $$netlist not found, run make synth SYNTH_TOPS=bll_top first"; exit 1; }; \
	  test -n "$(GATE_CELLS)" -a -f $(GATE_CELL_DIR)/empty.v || { echo "ERROR: no ASAP7 cell models in $(GATE_CELL_DIR)"; exit 1; }; \
	  echo "gate_test bll_top netlist ($(GATE_TOP_PARAMS))"; \
	  $(PYTHON) dv/gate/run_netlist_test.py --params "$(GATE_TOP_PARAMS)" --seed $(SEED) \
	    --build-dir $(GATE_DIR)/test --netlist $$netlist \
	    --cells dv/gate/bll_macro_models.v $(GATE_CELLS) $(GATE_CELL_DIR)/empty.v; \
	fi
