# Thyone-PET build and test

SHELL := /bin/bash
BUILD ?= build
JOBS ?= 4

BUILDS := default small large odd
DEFS_default := THY_CH_SIDE=8 THY_GRID=32 THY_WIN=7 THY_DOI_BINS=4
DEFS_small := THY_CH_SIDE=6 THY_GRID=16 THY_WIN=5 THY_DOI_BINS=1
DEFS_large := THY_CH_SIDE=12 THY_GRID=48 THY_WIN=9 THY_DOI_BINS=4
DEFS_odd := THY_CH_SIDE=7 THY_GRID=20 THY_WIN=9 THY_DOI_BINS=3

# Coincidence processor builds: N_STREAMS, STREAM_DEPTH, MAX_GROUP, OPENER_DEPTH
COIN_BUILDS := default small odd large layout
COIN_DEFS_default := THY_COIN_N_STREAMS=48 THY_COIN_STREAM_DEPTH=32 THY_COIN_MAX_GROUP=8 THY_COIN_OPENER_DEPTH=64
COIN_DEFS_small := THY_COIN_N_STREAMS=2 THY_COIN_STREAM_DEPTH=8 THY_COIN_MAX_GROUP=4 THY_COIN_OPENER_DEPTH=16
COIN_DEFS_odd := THY_COIN_N_STREAMS=13 THY_COIN_STREAM_DEPTH=16 THY_COIN_MAX_GROUP=5 THY_COIN_OPENER_DEPTH=32
COIN_DEFS_large := THY_COIN_N_STREAMS=64 THY_COIN_STREAM_DEPTH=64 THY_COIN_MAX_GROUP=16 THY_COIN_OPENER_DEPTH=64
# Layout build: four streams keep a two-level merge tree, 128 slots keep the
# key and payload RAMs on fakeregfile_128x64 macros, and the group and opener
# sizes are the smallest the specification allows
COIN_DEFS_layout := THY_COIN_N_STREAMS=4 THY_COIN_STREAM_DEPTH=32 THY_COIN_MAX_GROUP=4 THY_COIN_OPENER_DEPTH=16

# Histogrammer builds: PENDING, BIN_W, RINGS_MAX
HIST_BUILDS := default small wide odd
HIST_DEFS_default := THY_HIST_PENDING=64 THY_HIST_BIN_W=16 THY_HIST_RINGS_MAX=128
HIST_DEFS_small := THY_HIST_PENDING=4 THY_HIST_BIN_W=16 THY_HIST_RINGS_MAX=16
HIST_DEFS_wide := THY_HIST_PENDING=16 THY_HIST_BIN_W=32 THY_HIST_RINGS_MAX=64
HIST_DEFS_odd := THY_HIST_PENDING=13 THY_HIST_BIN_W=16 THY_HIST_RINGS_MAX=48

CHECKERS := $(sort $(wildcard rtl/chk/*.sv))
HIST_CHECKERS := $(sort $(wildcard rtl/hist/chk/*.sv))
HIST_MACROS := dv/macros/fakeregfile_128x64.sv
COIN_CHECKERS := $(sort $(wildcard rtl/coin/chk/*.sv))
COIN_MACROS := dv/macros/fakeregfile_128x64.sv
MACROS := dv/macros/fakeram7_256x256.sv dv/macros/fakeram7_2048x39.sv dv/macros/fakeregfile_128x64.sv
TARGETS := $(BUILD)/targets

.PHONY: all lint test elab coverage formal mutants synth pnr gls clean
.PHONY: test-engine test-model test-unit test-top test-accuracy test-poisson
.PHONY: test-coin test-coin-model test-coin-unit test-coin-top
.PHONY: $(addprefix lint-,$(BUILDS)) lint-wrappers $(addprefix elab-,$(BUILDS))
.PHONY: lint-coin $(addprefix lint-coin-,$(COIN_BUILDS)) $(addprefix elab-coin-,$(COIN_BUILDS))
.PHONY: test-hist test-hist-model test-hist-unit test-hist-top model
.PHONY: lint-hist $(addprefix lint-hist-,$(HIST_BUILDS)) $(addprefix elab-hist-,$(HIST_BUILDS))

all: lint test elab

# Lint every shipped build, and the layout wrappers at the builds they are laid out at
ALL_WRAPPERS := $(basename $(notdir $(wildcard syn/pnr/thy_*_flat.sv)))
COIN_WRAPPERS := $(filter thy_coin_%,$(ALL_WRAPPERS))
HIST_WRAPPERS := $(filter thy_hist_%,$(ALL_WRAPPERS))
WRAPPERS := $(filter-out $(COIN_WRAPPERS) $(HIST_WRAPPERS),$(ALL_WRAPPERS))

lint: $(addprefix lint-,$(BUILDS)) lint-wrappers lint-coin lint-coin-wrappers lint-hist lint-hist-wrappers

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint: verilator $*"
	@verilator --lint-only -Wall lint/verilator.vlt $(addprefix +define+,$(DEFS_$*)) -f rtl/thy.f $(CHECKERS) $(MACROS) --top-module thy_top
	@echo "lint: slang $*"
	@slang --std=1800-2017 -q $(addprefix -D,$(DEFS_$*)) -f rtl/thy.f $(CHECKERS) $(MACROS) --top thy_top
	@echo "lint: PASS $*"

lint-wrappers:
	@set -e; $(foreach build,default small,$(foreach top,$(WRAPPERS), \
	  echo "lint: $(top) $(build)"; \
	  verilator --lint-only -Wall lint/verilator.vlt syn/pnr/wrappers.vlt $(addprefix +define+,$(DEFS_$(build))) \
	    -f rtl/thy.f $(MACROS) syn/pnr/$(top).sv --top-module $(top); \
	  slang --std=1800-2017 -q $(addprefix -D,$(DEFS_$(build))) -f rtl/thy.f $(MACROS) syn/pnr/$(top).sv --top $(top);))
	@echo "lint: PASS wrappers"

.PHONY: lint-coin-wrappers lint-hist-wrappers

lint-coin-wrappers:
	@set -e; $(foreach top,$(COIN_WRAPPERS), \
	  echo "lint: $(top) layout"; \
	  verilator --lint-only -Wall lint/coin.vlt syn/pnr/wrappers.vlt $(addprefix +define+,$(COIN_DEFS_layout)) \
	    -f rtl/thy_coin.f $(COIN_MACROS) syn/pnr/$(top).sv --top-module $(top); \
	  slang --std=1800-2017 -q $(addprefix -D,$(COIN_DEFS_layout)) -f rtl/thy_coin.f $(COIN_MACROS) syn/pnr/$(top).sv --top $(top);)
	@echo "lint: PASS coincidence processor wrappers"

lint-hist-wrappers:
	@set -e; $(foreach build,default small wide,$(foreach top,$(HIST_WRAPPERS), \
	  echo "lint: $(top) $(build)"; \
	  verilator --lint-only -Wall lint/hist.vlt syn/pnr/wrappers.vlt $(addprefix +define+,$(HIST_DEFS_$(build))) \
	    -f rtl/thy_hist.f $(HIST_MACROS) syn/pnr/$(top).sv --top-module $(top); \
	  slang --std=1800-2017 -q $(addprefix -D,$(HIST_DEFS_$(build))) -f rtl/thy_hist.f $(HIST_MACROS) syn/pnr/$(top).sv --top $(top);))
	@echo "lint: PASS histogrammer wrappers"

# Lint every coincidence processor build with its bound checkers
lint-coin: $(addprefix lint-coin-,$(COIN_BUILDS))

$(addprefix lint-coin-,$(COIN_BUILDS)): lint-coin-%:
	@echo "lint: verilator thy_coin_top $*"
	@verilator --lint-only -Wall lint/coin.vlt $(addprefix +define+,$(COIN_DEFS_$*)) -f rtl/thy_coin.f $(COIN_CHECKERS) $(COIN_MACROS) --top-module thy_coin_top
	@echo "lint: slang thy_coin_top $*"
	@slang --std=1800-2017 -q $(addprefix -D,$(COIN_DEFS_$*)) -f rtl/thy_coin.f $(COIN_CHECKERS) $(COIN_MACROS) --top thy_coin_top
	@echo "lint: PASS thy_coin_top $*"

# Lint every histogrammer build with its bound checkers
lint-hist: $(addprefix lint-hist-,$(HIST_BUILDS))

$(addprefix lint-hist-,$(HIST_BUILDS)): lint-hist-%:
	@echo "lint: verilator thy_hist_top $*"
	@verilator --lint-only -Wall lint/hist.vlt $(addprefix +define+,$(HIST_DEFS_$*)) -f rtl/thy_hist.f $(HIST_CHECKERS) $(HIST_MACROS) --top-module thy_hist_top
	@echo "lint: slang thy_hist_top $*"
	@slang --std=1800-2017 -q $(addprefix -D,$(HIST_DEFS_$*)) -f rtl/thy_hist.f $(HIST_CHECKERS) $(HIST_MACROS) --top thy_hist_top
	@echo "lint: PASS thy_hist_top $*"

# Elaborate every shipped build of the three blocks in Yosys
elab: $(addprefix elab-,$(BUILDS)) $(addprefix elab-coin-,$(COIN_BUILDS)) $(addprefix elab-hist-,$(HIST_BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@syn/elab.sh "$(DEFS_$*)" $(BUILD)/elab/$*

$(addprefix elab-coin-,$(COIN_BUILDS)): elab-coin-%:
	@syn/elab.sh "$(COIN_DEFS_$*)" $(BUILD)/elab/coin_$* rtl/thy_coin.f thy_coin_top

$(addprefix elab-hist-,$(HIST_BUILDS)): elab-hist-%:
	@syn/elab.sh "$(HIST_DEFS_$*)" $(BUILD)/elab/hist_$* rtl/thy_hist.f thy_hist_top

# Self-checking tests of the three blocks, the engine's two target jobs run beside the regressions
test:
	@$(MAKE) --no-print-directory -j4 test-model test-unit test-top test-accuracy test-poisson \
	  test-coin-model test-coin-unit test-coin-top test-hist-model test-hist-unit test-hist-top

# Tests of one block alone
test-engine:
	@$(MAKE) --no-print-directory -j4 test-model test-unit test-top test-accuracy test-poisson

test-coin:
	@$(MAKE) --no-print-directory -j3 test-coin-model test-coin-unit test-coin-top

test-hist:
	@$(MAKE) --no-print-directory -j3 test-hist-model test-hist-unit test-hist-top

test-model:
	@python3 dv/model/test_light.py
	@python3 dv/model/test_model.py
	@python3 dv/tests/check_regs_header.py

test-unit:
	@bash dv/unit/knn/run.sh --build-dir $(BUILD)/knn_unit

test-top:
	@python3 dv/tests/run_regression.py --out $(BUILD)/regression

test-accuracy:
	@python3 dv/model/gen_tests.py accuracy --out $(TARGETS)/accuracy --cache $(TARGETS)/cache_accuracy
	@python3 dv/tb/run_tests.py --build $(TARGETS)/tb_accuracy $(TARGETS)/accuracy
	@python3 dv/model/measure_accuracy.py $(TARGETS)/accuracy

test-poisson:
	@python3 dv/model/gen_tests.py poisson --out $(TARGETS)/poisson --cache $(TARGETS)/cache_poisson
	@python3 dv/tb/run_tests.py --build $(TARGETS)/tb_poisson $(TARGETS)/poisson

test-coin-model:
	@python3 dv/coin/model/test_model.py
	@python3 dv/coin/check_regs_header.py

test-coin-unit:
	@bash dv/coin/unit/merge/run.sh --build-dir $(BUILD)/coin_merge_unit

test-coin-top:
	@python3 dv/coin/run_regression.py --out $(BUILD)/coin_regression --jobs 2

test-hist-model:
	@python3 dv/hist/model/test_model.py
	@python3 dv/coin/check_regs_header.py --block hist

test-hist-unit:
	@bash dv/hist/unit/axi/run.sh --build-dir $(BUILD)/hist_axi_unit
	@bash dv/hist/unit/rmw/run.sh --build-dir $(BUILD)/hist_rmw_unit

test-hist-top:
	@python3 dv/coin/run_regression.py --block hist --out $(BUILD)/hist_regression --jobs 2

# Murphi models of the histogrammer's table protocol, outside CI
model:
	@MURPHI_BUILD=$(BUILD)/murphi bash formal/murphi/run.sh

# Line and branch coverage with the test plan's cover points
coverage:
	@python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs 2

# SymbiYosys proofs at small sizes
formal:
	@FORMAL_BUILD=$(BUILD)/formal bash formal/run.sh

# Planted faults against their tests
mutants:
	@python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --out $(BUILD)/mutants --jobs $(JOBS)
	@python3 dv/mutants/run_mutants.py --table dv/mutants/hist_mutants.tsv --out $(BUILD)/mutants_hist --jobs $(JOBS)

# Synthesize the default build of each block and time it at both corners, outside CI
FLOW_HOME ?= /opt/orfs/flow
SYNTH_WORK ?= $(abspath $(BUILD))/synth
SYNTH_RESULTS = $(SYNTH_WORK)/results/asap7/thy_top/base
COIN_SYNTH_RESULTS = $(SYNTH_WORK)/results/asap7/thy_coin_top/base
COIN_STA = $(SYNTH_WORK)/sta_coin
COIN_UNITS := u_in u_store u_merge u_prompt u_delay u_ctrl
HIST_SYNTH_RESULTS = $(SYNTH_WORK)/results/asap7/thy_hist_top/base
HIST_STA = $(SYNTH_WORK)/sta_hist
HIST_UNITS := u_in u_geom u_lor u_addr u_rmw u_clear u_axi u_ctrl

.PHONY: synth-engine synth-coin synth-hist

synth: synth-engine synth-coin synth-hist

synth-engine:
	@echo "synth: yosys through the OpenROAD flow in $(SYNTH_WORK)"
	@TMPDIR=/tmp TERM=xterm $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_WORK) NUM_CORES=4 synth
	@for corner in WC BC; do \
	  STA_CORNER=$$corner STA_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v STA_SDC=$(CURDIR)/syn/constraints.sdc \
	  STA_OUT=$(SYNTH_WORK)/sta FLOW_HOME=$(FLOW_HOME) sta -no_init -no_splash -threads 4 -exit syn/sta.tcl \
	  > $(SYNTH_WORK)/sta_$$corner.log 2>&1 || { echo "synth: FAIL, see $(SYNTH_WORK)/sta_$$corner.log"; exit 1; }; \
	  grep '^sta:' $(SYNTH_WORK)/sta_$$corner.log; \
	done
	@python3 syn/report.py $(SYNTH_WORK) WC

synth-coin:
	@echo "synth: thy_coin_top at the default build through the OpenROAD flow in $(SYNTH_WORK)"
	@TMPDIR=/tmp TERM=xterm $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_WORK) \
	  THY_DESIGN=thy_coin_top THY_DEFS="$(COIN_DEFS_default)" NUM_CORES=4 synth
	@for corner in WC BC; do \
	  STA_DESIGN=thy_coin_top STA_UNITS="$(COIN_UNITS)" STA_CORNER=$$corner STA_NETLIST=$(COIN_SYNTH_RESULTS)/1_2_yosys.v \
	  STA_SDC=$(CURDIR)/syn/constraints.sdc STA_OUT=$(COIN_STA) FLOW_HOME=$(FLOW_HOME) \
	  sta -no_init -no_splash -threads 4 -exit syn/sta.tcl > $(SYNTH_WORK)/sta_coin_$$corner.log 2>&1 \
	  || { echo "synth: FAIL, see $(SYNTH_WORK)/sta_coin_$$corner.log"; exit 1; }; \
	  grep '^sta:' $(SYNTH_WORK)/sta_coin_$$corner.log; \
	done
	@set -o pipefail; python3 syn/report.py $(SYNTH_WORK) WC --design thy_coin_top --sta $(COIN_STA) \
	  | tee $(SYNTH_WORK)/report_thy_coin_top.txt

synth-hist:
	@echo "synth: thy_hist_top at the default build through the OpenROAD flow in $(SYNTH_WORK)"
	@TMPDIR=/tmp TERM=xterm $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_WORK) \
	  THY_DESIGN=thy_hist_top THY_DEFS="$(HIST_DEFS_default)" NUM_CORES=4 synth
	@for corner in WC BC; do \
	  STA_DESIGN=thy_hist_top STA_UNITS="$(HIST_UNITS)" STA_CORNER=$$corner STA_NETLIST=$(HIST_SYNTH_RESULTS)/1_2_yosys.v \
	  STA_SDC=$(CURDIR)/syn/constraints.sdc STA_OUT=$(HIST_STA) FLOW_HOME=$(FLOW_HOME) \
	  sta -no_init -no_splash -threads 4 -exit syn/sta.tcl > $(SYNTH_WORK)/sta_hist_$$corner.log 2>&1 \
	  || { echo "synth: FAIL, see $(SYNTH_WORK)/sta_hist_$$corner.log"; exit 1; }; \
	  grep '^sta:' $(SYNTH_WORK)/sta_hist_$$corner.log; \
	done
	@set -o pipefail; python3 syn/report.py $(SYNTH_WORK) WC --design thy_hist_top --sta $(HIST_STA) \
	  | tee $(SYNTH_WORK)/report_thy_hist_top.txt

# Lay out every unit of the three blocks, two runs at a time, outside CI
PNR_WORK ?= $(abspath $(BUILD))/pnr
PNR_RUNS := knn_default ctrl_default coarse_default time_default ref_default dist_small ingest_default norm_small
COIN_PNR_RUNS := coin_in_layout coin_store_layout coin_merge_layout coin_prompt_layout coin_delay_layout coin_ctrl_layout
HIST_PNR_RUNS := hist_in_default hist_geom_default hist_lor_small hist_addr_default hist_rmw_wide hist_clear_default \
                 hist_axi_default hist_ctrl_default
ALL_PNR_RUNS := $(PNR_RUNS) $(COIN_PNR_RUNS) $(HIST_PNR_RUNS)

# Runs whose detailed routing needs more than about 9 GB route one at a time
PNR_HEAVY := ref_default ingest_default norm_small hist_lor_small hist_axi_default
route_lock = $(if $(filter $(1),$(PNR_HEAVY)),THY_ROUTE_LOCK=$(PNR_WORK)/route.lock)

.PHONY: $(addprefix pnr-,$(ALL_PNR_RUNS))

# Judge by each run's verdict line alone: PASS passes, and FAIL or no line fails
pnr:
	@mkdir -p $(PNR_WORK); $(MAKE) --no-print-directory -k -j2 $(addprefix pnr-,$(ALL_PNR_RUNS)); \
	status=0; \
	for run in $(ALL_PNR_RUNS); do \
	  line=$$(grep -s '^verdict: verdict ' $(PNR_WORK)/$$run/verdict.txt | tail -n 1); \
	  case "$$line" in \
	    "verdict: verdict PASS") echo "pnr: $$run PASS" ;; \
	    "verdict: verdict FAIL"*) echo "pnr: $$run $${line#verdict: verdict }"; status=1 ;; \
	    *) echo "pnr: no verdict for $$run"; status=1 ;; \
	  esac; \
	done; \
	exit $$status

$(addprefix pnr-,$(PNR_RUNS)): pnr-%:
	@mkdir -p $(PNR_WORK); FLOW_HOME=$(FLOW_HOME) NUM_CORES=3 $(call route_lock,$*) \
	  syn/pnr/run.sh thy_$(word 1,$(subst _, ,$*))_flat $(word 2,$(subst _, ,$*)) \
	  "$(DEFS_$(word 2,$(subst _, ,$*)))" $(PNR_WORK)/$*

$(addprefix pnr-,$(COIN_PNR_RUNS)): pnr-coin_%:
	@mkdir -p $(PNR_WORK); FLOW_HOME=$(FLOW_HOME) NUM_CORES=3 $(call route_lock,coin_$*) \
	  syn/pnr/run.sh thy_coin_$(word 1,$(subst _, ,$*))_flat $(word 2,$(subst _, ,$*)) \
	  "$(COIN_DEFS_$(word 2,$(subst _, ,$*)))" $(PNR_WORK)/coin_$*

$(addprefix pnr-,$(HIST_PNR_RUNS)): pnr-hist_%:
	@mkdir -p $(PNR_WORK); FLOW_HOME=$(FLOW_HOME) NUM_CORES=3 $(call route_lock,hist_$*) \
	  syn/pnr/run.sh thy_hist_$(word 1,$(subst _, ,$*))_flat $(word 2,$(subst _, ,$*)) \
	  "$(HIST_DEFS_$(word 2,$(subst _, ,$*)))" $(PNR_WORK)/hist_$*

# Gate-level smoke test and reset check of the make synth and make synth-coin
# netlists, outside CI. Both blocks run even when the first fails.
.PHONY: gls-engine gls-coin

gls:
	@status=0; $(MAKE) --no-print-directory gls-engine || status=1; \
	$(MAKE) --no-print-directory gls-coin || status=1; \
	exit $$status

gls-engine:
	@python3 dv/gls/run_gls.py --netlist $(SYNTH_WORK)/results/asap7/thy_top/base/1_2_yosys.v \
	  --flow-home $(FLOW_HOME) --build $(abspath $(BUILD))/gls

gls-coin:
	@python3 dv/gls/run_gls.py --top thy_coin_top \
	  --netlist $(SYNTH_WORK)/results/asap7/thy_coin_top/base/1_2_yosys.v \
	  --params default --flow-home $(FLOW_HOME) --build $(abspath $(BUILD))/gls_coin

clean:
	rm -rf $(BUILD)
