SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

BUILD := build
JOBS ?= $(shell nproc)
SIM_BUILD_JOBS ?= 1

# file lists
RTL_FILELIST := rtl/lbn.f
MODEL_FILELIST := rtl/lbn_models.f
CHECKER_FILELIST := rtl/lbn_chk.f
LINT_WAIVERS := rtl/lint_waivers.vlt
MACRO_MODEL_FILES := $(addprefix rtl/,$(shell cat $(MODEL_FILELIST)))
BUILDS := default no_ecc no_guard no_rfm no_counters
build_filelist = $(if $(FILELIST),$(FILELIST),rtl/builds/$(1).f)

include syn/synth.mk
include tools/tools.mk
include tools/gls.mk
include dv/formal/formal.mk

# Until the group top is listed in rtl/lbn.f every listed module is linted and elaborated
# as its own top, on the default build only, because the omissions are parameters of the group.
GROUP_TOP := lbn_group
RTL_MODULES := $(filter-out %_pkg,$(basename $(notdir $(shell cat $(RTL_FILELIST)))))
ifeq ($(origin TOP),undefined)
  CHECK_TOPS := $(if $(filter $(GROUP_TOP),$(RTL_MODULES)),$(GROUP_TOP),$(RTL_MODULES))
  SYNTH_TOP := lbn_channel
else
  CHECK_TOPS := $(TOP)
  SYNTH_TOP := $(TOP)
endif
CHECK_BUILDS ?= $(if $(filter $(GROUP_TOP),$(CHECK_TOPS)),$(BUILDS),default)
CHECK_PAIRS := $(foreach build,$(CHECK_BUILDS),$(addprefix $(build)/,$(CHECK_TOPS)))
pair_build = $(firstword $(subst /, ,$(1)))
pair_top = $(lastword $(subst /, ,$(1)))

.PHONY: all lint elab test sim sim-check sim-verilator sim-fourstate model synth coverage formal mutants mutant-equiv pnr pnr-layout pnr-equiv gls gls-netlist gls-reset gls-harness tools clean

all: lint elab test

# lint
VERILATOR_LINT_FLAGS := --lint-only --quiet -Wall +define+LBN_RAM_MACROS
SLANG_LINT_FLAGS := -q -Wextra -Werror --error-limit=0 -DLBN_RAM_MACROS
LINT_TARGETS := $(addprefix lint/,$(CHECK_PAIRS))

# The runs go side by side, each run's output held until it ends.
lint:
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target $(LINT_TARGETS)
	@echo "lint: $(words $(LINT_TARGETS)) runs clean"

.PHONY: $(LINT_TARGETS)
$(LINT_TARGETS): lint/%:
	@echo "lint $*"
	@verilator $(VERILATOR_LINT_FLAGS) --top-module $(call pair_top,$*) $(LINT_WAIVERS) \
		-F $(call build_filelist,$(call pair_build,$*)) -F $(MODEL_FILELIST)
	@slang $(SLANG_LINT_FLAGS) --top $(call pair_top,$*) \
		-F $(call build_filelist,$(call pair_build,$*)) -F $(MODEL_FILELIST) -F $(CHECKER_FILELIST)

# elaboration checks of synthesis, with the clock gate as a black box
ELAB_TARGETS := $(filter-out %/$(CLOCK_GATE_MODULE),$(addprefix elab/,$(CHECK_PAIRS)))

elab:
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target $(ELAB_TARGETS)
	@echo "elab: $(words $(ELAB_TARGETS)) runs clean"

.PHONY: $(ELAB_TARGETS)
$(ELAB_TARGETS): elab/%:
	@echo "elab $*"
	@$(call elab_run,$(call pair_top,$*),$(call build_filelist,$(call pair_build,$*)))

# tests from dv/tests.list
test:
	@python3 scripts/run_tests --jobs $(JOBS) $(if $(TESTS),--only '$(TESTS)')

# one testbench: make sim TB=dv/unit/fifo SIM=verilator|fourstate SEED=1
TB ?=
SIM ?= verilator
SEED ?= 1
TB_TOP ?= tb
DEFINES ?=
PLUSARGS ?=
OUT ?= $(if $(TEST_OUT),$(TEST_OUT),$(BUILD)/sim/$(notdir $(TB))_$(SIM))
SIM_FILELISTS = $(RTL_FILELIST) $(MODEL_FILELIST) $(CHECKER_FILELIST) $(TB)/tb.f
VERILATOR_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique
# A testbench runs for seconds, but its test sequence becomes one coroutine of some 100,000 lines,
# which GCC takes minutes to compile at -O1 (the queue testbench 380 s, against 70 s at -O0).
VERILATOR_SIM_FLAGS += -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0
# A mutant only has to simulate, so its warnings do not stop the build.
VERILATOR_SIM_FLAGS += $(if $(MUTANT),-Wno-fatal)
VERILATOR_SIM_FLAGS += --coverage-line --coverage-user
VERILATOR_RUN_FLAGS := +verilator+rand+reset+2 +verilator+coverage+file+$(OUT)/coverage.dat

# Runs of one testbench with the same defines share one build, locked
# against parallel tests.
empty :=
space := $(empty) $(empty)
SIM_KEY = $(notdir $(TB))$(if $(strip $(DEFINES)),_$(subst $(space),_,$(strip $(DEFINES))))$(if $(MUTANT),_mutant)
SIM_MDIR = $(BUILD)/sim/verilator/$(SIM_KEY)

sim: sim-$(SIM)

sim-check:
	@test -n "$(TB)" -a -f "$(TB)/tb.f" || { echo "sim: TB must name a folder with tb.f"; exit 1; }
	@mkdir -p $(OUT)

sim-verilator: sim-check
	@mkdir -p $(SIM_MDIR)
	@flock $(SIM_MDIR).lock verilator $(VERILATOR_SIM_FLAGS) --top-module $(TB_TOP) --Mdir $(SIM_MDIR) \
		--build-jobs $(SIM_BUILD_JOBS) $(addprefix +define+,$(DEFINES)) $(addprefix -F ,$(SIM_FILELISTS)) \
		> $(OUT)/build.log 2>&1 || { cat $(OUT)/build.log; exit 1; }
	@echo "BUILD OK"
	@$(SIM_MDIR)/V$(TB_TOP) $(VERILATOR_RUN_FLAGS) +verilator+seed+$(SEED) +seed=$(SEED) $(PLUSARGS)

sim-fourstate: sim-check
	@$(call fourstate_build,$(OUT),$(TB_TOP),$(SIM_FILELISTS),$(DEFINES)) \
		> $(OUT)/build.log 2>&1 || { cat $(OUT)/build.log; exit 1; }
	@echo "BUILD OK"
	@$(call fourstate_run,$(OUT),$(TB_TOP),$(SIM_FILELISTS),$(DEFINES),$(SEED),$(PLUSARGS))

# Murphi models, outside CI. A model's .variants table lists its earlier
# rules, and each must fail with the counterexample the table gives.
MODELS := $(wildcard model/*.m)
MODEL_VARIANTS := $(wildcard model/*.variants)
MODEL_SECONDS ?= 300
MODEL_JOBS ?= 2

model:
	@test -n "$(MODELS)" || { echo "model: no models in model/"; exit 1; }
	@mkdir -p $(BUILD)/model
	@for model in $(MODELS); do \
		name=$$(basename $$model .m); \
		echo "model $$name"; \
		rumur --threads 2 --output $(BUILD)/model/$$name.c $$model || exit 1; \
		cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread || exit 1; \
		timeout $(MODEL_SECONDS) $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1; \
		status=$$?; tail -n 12 $(BUILD)/model/$$name.log; \
		test $$status -eq 0 || { echo "model $$name failed ($$status)"; exit 1; }; \
	done
	$(if $(MODEL_VARIANTS),@python3 scripts/model_variants --build $(BUILD)/model \
		--seconds $(MODEL_SECONDS) --jobs $(MODEL_JOBS) $(MODEL_VARIANTS))

# synthesis: make synth [TOP=lbn_fifo] [PARAMS="DEPTH=8 WIDTH=32"] [BUILD_NAME=no_ecc] [KEEP_UNITS=1]
BUILD_NAME ?= default
PARAMS ?=
KEEP_UNITS ?=
SYNTH_THREADS ?= $(JOBS)
SYNTH_OUT = $(BUILD)/synth/$(SYNTH_TOP)

synth:
	@mkdir -p $(SYNTH_OUT)
	@$(call synth_run,$(SYNTH_TOP),$(call build_filelist,$(BUILD_NAME)),$(SYNTH_OUT),$(addprefix -G,$(PARAMS)),$(if $(KEEP_UNITS),$(KEPT_UNITS_$(SYNTH_TOP)))) \
		> $(SYNTH_OUT)/synth.log 2>&1 || { tail -n 30 $(SYNTH_OUT)/synth.log; exit 1; }
	@! $(call synth_sdc_warnings,$(SYNTH_OUT)/synth.log) || { echo "synth: a constraint line was skipped"; exit 1; }
	@cat $(SYNTH_OUT)/summary.txt

# formal proofs, jobs and recipe in dv/formal/formal.mk
formal:
	@$(formal_run)


# mutants from dv/mutants/table.tsv
mutants:
	@python3 scripts/mutants_run --jobs $(JOBS) $(if $(IDS),--ids '$(IDS)')

# a surviving mutant proved equal to the tree: make mutant-equiv TOP=lbn_cmd_sched COPY=build/mutants/m016
COPY ?=

mutant-equiv:
	@test -n "$(COPY)" -a -d "$(COPY)/rtl" || { echo "mutant-equiv: COPY must name a copy of the tree"; exit 1; }
	@$(call equiv_copy_run,$(TOP),$(COPY),$(BUILD)/mutants/equiv/$(notdir $(COPY)))

# line and branch coverage of the Verilator runs
COVERAGE_MIN ?= 90

# Every Verilator run counts coverage, so a test that passed on the same
# inputs in `make test` is not run again.
coverage:
	@status=0; \
	python3 scripts/run_tests --reuse --jobs $(JOBS) $(if $(TESTS),--only '$(TESTS)') || status=1; \
	python3 scripts/coverage_report --min $(COVERAGE_MIN) $(if $(TESTS),--only '$(TESTS)') || status=1; \
	exit $$status

# place and route of the channel and the group-level units, then the
# equivalence of the routed netlists and the gate-level test
PNR_TOPS ?= lbn_reset_sync lbn_apb_bridge lbn_grp_regs lbn_grp_tset lbn_channel
NUM_CORES ?= $(JOBS)
PNR_OUT = $(BUILD)/pnr
PNR_FINAL_FILES := 6_final.v 6_final.sdc 6_final.def 6_final.odb 6_final.gds 6_final.spef
PNR_LAYOUT_TARGETS := $(addprefix pnr-layout/,$(PNR_TOPS))

pnr:
	@failed=""; \
	for step in pnr-layout pnr-equiv gls; do \
		start=$$SECONDS; \
		$(MAKE) --no-print-directory $$step || failed="$$failed $$step"; \
		echo "$$step: $$((SECONDS - start)) s"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAILED at$$failed"; exit 1; fi; \
	echo "pnr: PASSED, every layout checked, every routed netlist proved equal to the RTL, gate-level run passed"

# Every unit is laid out even if one fails, so that the table lists them all.
pnr-layout:
	@status=0; \
	$(MAKE) --no-print-directory -k $(PNR_LAYOUT_TARGETS) || status=1; \
	python3 syn/pnr/check_layout $(addprefix $(PNR_OUT)/,$(PNR_TOPS)) || status=1; \
	exit $$status

# Each unit is synthesized into its layout folder, because the layout keeps the channel's units
# and make synth does not.
.PHONY: $(PNR_LAYOUT_TARGETS)
$(PNR_LAYOUT_TARGETS): pnr-layout/%:
	@echo "pnr-layout $*"
	@rm -rf $(PNR_OUT)/$* && mkdir -p $(PNR_OUT)/$*/flow $(PNR_OUT)/$*/synth
	@$(call synth_run,$*,$(call build_filelist,default),$(PNR_OUT)/$*/synth,,$(KEPT_UNITS_$*)) \
		> $(PNR_OUT)/$*/synth/synth.log 2>&1 || { tail -n 30 $(PNR_OUT)/$*/synth/synth.log; exit 1; }
	@! $(call synth_sdc_warnings,$(PNR_OUT)/$*/synth/synth.log) || \
		{ echo "pnr-layout $*: synthesis could not run the lines of $(SDC_FILE) above"; exit 1; }
	@start=$$SECONDS; status=0; \
	$(call pnr_run,$*,$(PNR_OUT)/$*/synth/$*.v,$(PNR_OUT)/$*/flow,$(NUM_CORES)) \
		> $(PNR_OUT)/$*/flow.log 2>&1 || { tail -n 40 $(PNR_OUT)/$*/flow.log; status=1; }; \
	echo "run_time_s $$((SECONDS - start))" > $(PNR_OUT)/$*/run_time.txt; \
	cat $(addprefix $(call pnr_flow_reports,$*,$(PNR_OUT)/$*/flow)/,5_route_checks.rpt 6_final_checks.rpt) \
		$(PNR_OUT)/$*/run_time.txt > $(PNR_OUT)/$*/layout_checks.rpt 2> /dev/null; \
	exit $$status
	@cp $(addprefix $(call pnr_flow_results,$*,$(PNR_OUT)/$*/flow)/,$(PNR_FINAL_FILES)) $(PNR_OUT)/$*/

# laid-out netlists proved equal to the tree: make pnr-equiv [PNR_TOPS="lbn_channel lbn_grp_regs"] [PNR_DIR=build/pnr]
# Every unit is proved even if one fails.
PNR_DIR ?= $(BUILD)/pnr
EQUIV_CLOCKS := clk pclk
EQUIV_RESETS := $(RESET_PORTS) async_rst_n
EQUIV_TARGETS := $(addprefix pnr-equiv/,$(PNR_TOPS))

pnr-equiv:
	@$(MAKE) --no-print-directory -k $(EQUIV_TARGETS) || { echo "pnr-equiv: a proof failed or ended with no answer"; exit 1; }
	@echo "pnr-equiv: $(words $(EQUIV_TARGETS)) netlists equal to the RTL"

.PHONY: $(EQUIV_TARGETS)
$(EQUIV_TARGETS): pnr-equiv/%:
	@$(call equiv_netlist_run,$*,$(PNR_DIR)/$*/6_final.v,$(PNR_DIR)/$*/synth,$(BUILD)/pnr-equiv/$*,$(KEPT_UNITS_$*))

# synthesized group at gate level: make gls [GLS_NETLIST=build/synth/lbn_group/lbn_group.v]
# Without GLS_NETLIST the group is synthesized first, from the default build.
GLS_TOP := lbn_group
GLS_NETLIST ?=
GLS_NETLIST_FILE = $(if $(GLS_NETLIST),$(GLS_NETLIST),$(BUILD)/synth/$(GLS_TOP)/$(GLS_TOP).v)
GLS_TEST ?= smoke
GLS_OUT := $(BUILD)/gls
GLS_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) $(PLATFORM_DIR)/verilog/stdcell/empty.v
GLS_MODELS = $(GLS_CELL_MODELS) $(MACRO_MODEL_FILES) rtl/lbn_pkg.sv

gls: gls-reset gls-harness

gls-netlist:
	@$(if $(GLS_NETLIST),,$(MAKE) --no-print-directory -s synth TOP=$(GLS_TOP) BUILD_NAME=default)
	@test -f $(GLS_NETLIST_FILE) || { echo "gls: no netlist $(GLS_NETLIST_FILE)"; exit 1; }
	@test -n "$(filter-out %/empty.v,$(GLS_CELL_MODELS))" || { echo "gls: no cell models in $(PLATFORM_DIR)/verilog/stdcell"; exit 1; }

# The testbench passes only if it prints PASS, so a run cut short fails too.
gls-reset: gls-netlist
	@mkdir -p $(GLS_OUT)/reset
	@$(call gls_fourstate_run,$(GLS_OUT)/reset,tb,$(GLS_MODELS) $(GLS_NETLIST_FILE) dv/gls/reset_tb.sv) \
		> $(abspath $(GLS_OUT))/reset/sim.log 2>&1 || { tail -n 30 $(abspath $(GLS_OUT))/reset/sim.log; exit 1; }
	@grep -h '^RESULT' $(GLS_OUT)/reset/sim.log
	@grep -q '^PASS' $(GLS_OUT)/reset/sim.log || { echo "gls-reset: no PASS line"; exit 1; }
	@echo "gls-reset: passed"

# The harness is built around the netlist in place of the RTL and without the bound checkers,
# whose modules the netlist no longer has. PINNOTFOUND is off because the testbench top
# passes the build parameters, which a netlist lacks. LBN_TB_NETLIST ties off the testbench's
# view of the timing-set handshake, whose nets inside the group the netlist no longer has.
GLS_HARNESS_SOURCES = -Wno-PINNOTFOUND +define+LBN_TB_NETLIST $(abspath $(GLS_MODELS) $(GLS_NETLIST_FILE)) \
	$(abspath dv/harness/lbn_tb_top.sv) $$(HARNESS_CXX)

gls-harness: gls-netlist
	@mkdir -p $(GLS_OUT)/harness
	@$(MAKE) --no-print-directory -s -f dv/harness/harness.mk harness-run HARNESS_SIM=fourstate HARNESS_BUILD=default \
		HARNESS_OUT=$(abspath $(GLS_OUT)/harness) HARNESS_TEST=$(GLS_TEST) \
		HARNESS_VSOURCES='$(GLS_HARNESS_SOURCES)' HARNESS_RTL_DEPS='$(abspath $(GLS_MODELS) $(GLS_NETLIST_FILE))' \
		> $(GLS_OUT)/harness/run.log 2>&1 || { tail -n 30 $(GLS_OUT)/harness/run.log; exit 1; }
	@grep -h '^simulated' $(GLS_OUT)/harness/run.log
	@grep -q '^PASS' $(GLS_OUT)/harness/run.log || { tail -n 30 $(GLS_OUT)/harness/run.log; echo "gls-harness: no PASS line"; exit 1; }
	@echo "gls-harness: $(GLS_TEST) passed"

tools:
	@$(tools_check)

clean:
	rm -rf $(BUILD)
