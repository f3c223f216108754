HARNESS_MK := $(abspath $(lastword $(MAKEFILE_LIST)))
HARNESS_TOP := $(abspath $(dir $(HARNESS_MK))/../..)
HARNESS_OUT ?= $(HARNESS_TOP)/build/harness
HARNESS_BUILD ?= default
HARNESS_VERILATE ?= verilator
HARNESS_JOBS ?= $(shell nproc)
HARNESS_SEED ?= 1

# the four-state simulator takes Verilator's options and builds the same harness
ifndef FOURSTATE_VERILATE
-include $(HARNESS_TOP)/tools/tools.mk
endif

HARNESS_CXX := $(wildcard $(HARNESS_TOP)/dv/harness/*.cpp) \
  $(wildcard $(HARNESS_TOP)/dv/model/*.cpp) \
  $(wildcard $(HARNESS_TOP)/dv/tests/top/*.cpp)
HARNESS_HEADERS := $(wildcard $(HARNESS_TOP)/dv/harness/*.h) \
  $(wildcard $(HARNESS_TOP)/dv/model/*.h) \
  $(wildcard $(HARNESS_TOP)/dv/tests/top/*.h) \
  $(wildcard $(HARNESS_TOP)/include/*.h)
HARNESS_RTL_DEPS := $(wildcard $(HARNESS_TOP)/rtl/*.sv $(HARNESS_TOP)/rtl/*/*.sv $(HARNESS_TOP)/rtl/*.f \
  $(HARNESS_TOP)/rtl/builds/*.f $(HARNESS_TOP)/dv/builds/*.f) $(HARNESS_TOP)/dv/harness/lbn_tb_top.sv

# test-only builds are kept in dv/builds
HARNESS_BUILD_FILE := $(firstword $(wildcard $(HARNESS_TOP)/rtl/builds/$(HARNESS_BUILD).f \
  $(HARNESS_TOP)/dv/builds/$(HARNESS_BUILD).f))

# The testbench top passes ROW_SIG_W to the group only for a build that sets
# it, because the group of the other builds may not have the parameter.
HARNESS_DEFINES := $(if $(and $(HARNESS_BUILD_FILE),$(shell grep -l ROW_SIG_W $(HARNESS_BUILD_FILE))),+define+LBN_TB_ROW_SIG_W)

# units that the shipped file list does not name yet, packages first
HARNESS_LISTED := $(addprefix $(HARNESS_TOP)/rtl/,$(shell grep -o '^[A-Za-z0-9_/]*\.sv' $(HARNESS_TOP)/rtl/lbn.f))
HARNESS_UNLISTED := $(filter-out $(HARNESS_LISTED),$(wildcard $(HARNESS_TOP)/rtl/lbn_*.sv))
HARNESS_RTL_EXTRA := $(filter %_pkg.sv,$(HARNESS_UNLISTED)) $(filter-out %_pkg.sv,$(HARNESS_UNLISTED))

HARNESS_INCLUDES := -I$(HARNESS_TOP)/dv/harness -I$(HARNESS_TOP)/dv/model -I$(HARNESS_TOP)/dv/tests/top -I$(HARNESS_TOP)/include
HARNESS_VFLAGS := --cc --exe --build -j $(HARNESS_JOBS) --top-module lbn_tb_top \
  --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style

# Verilator builds
# The optimization level stays out of -CFLAGS, where it would come after OPT_SLOW. The coverage
# set-up of a channel is one function of some 12,000 calls, which GCC compiles in minutes at -O1
# and in seconds at -O0, and it runs once. The generated files are a megabyte or more each, and
# grouped as Verilator does by default they compile about half again slower.
HARNESS_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
HARNESS_VERILATOR_FLAGS := --output-groups 0 -MAKEFLAGS "$(HARNESS_OPT)" -CFLAGS "-std=c++17 $(HARNESS_INCLUDES)"

# four-state builds, with their own runtime
HARNESS_FOURSTATE_FLAGS := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" -CFLAGS "-std=c++17 -O1 $(HARNESS_INCLUDES)"

HARNESS_VSOURCES = $(HARNESS_DEFINES) -F $(HARNESS_BUILD_FILE) -F $(HARNESS_TOP)/rtl/lbn_models.f \
  $(HARNESS_RTL_EXTRA) -F $(HARNESS_TOP)/rtl/lbn_chk.f $(HARNESS_TOP)/dv/harness/lbn_tb_top.sv $(HARNESS_CXX)

# $(1) folder, $(2) extra options, $(3) sources
define harness_verilate
	@test -n "$(HARNESS_BUILD_FILE)" || { echo "harness: no $(HARNESS_BUILD).f in rtl/builds or dv/builds"; exit 1; }
	@mkdir -p $(1)
	$(HARNESS_VERILATE) $(HARNESS_VFLAGS) $(2) -Mdir $(1) -o lbn_harness $(3) > $(1)/build.log 2>&1 \
	  || { tail -40 $(1)/build.log; exit 1; }
endef

# Shared objects
# The harness, models and tests that do not include a model header, and Verilator's runtime, are
# the same in every Verilator build of one kind (coverage or trace). They are compiled once by
# Verilator's own makefile around an empty top, so that they get the flags of the builds, and
# joined into one object, because an archive would drop the tests that only register themselves.
# A build links that object in place of its own runtime, and fails if its switches differ.
HARNESS_MODEL_CXX := $(shell grep -l '#include "Vlbn_tb_top' $(HARNESS_CXX))
HARNESS_SHARED_CXX := $(filter-out $(HARNESS_MODEL_CXX),$(HARNESS_CXX))
HARNESS_SWITCHES := ^VM_(COVERAGE|SC|TIMING|TRACE|TRACE_FST|TRACE_VCD|TRACE_SAIF|VPI) =
harness_shared_object = $(HARNESS_OUT)/shared_$(1)/lbn_harness_shared.o
harness_shared_sources = $(filter-out $(HARNESS_SHARED_CXX),$(HARNESS_VSOURCES)) $(call harness_shared_object,$(1))
harness_switches = $$(grep -E '$(HARNESS_SWITCHES)' $(1))

# $(1) shared object, $(2) extra options
define harness_shared
	@mkdir -p $(dir $(1))
	@printf 'module lbn_harness_shared;\nendmodule\n' > $(dir $(1))lbn_harness_shared.sv
	$(HARNESS_VERILATE) --cc --exe $(HARNESS_VERILATOR_FLAGS) $(2) --top-module lbn_harness_shared -Mdir $(dir $(1)) \
	  $(dir $(1))lbn_harness_shared.sv $(HARNESS_SHARED_CXX) > $(dir $(1))build.log 2>&1 \
	  || { tail -40 $(dir $(1))build.log; exit 1; }
	$(MAKE) --no-print-directory -s -C $(dir $(1)) -f Vlbn_harness_shared.mk -f $(HARNESS_TOP)/dv/harness/shared.mk \
	  -j $(HARNESS_JOBS) $(HARNESS_OPT) lbn_harness_shared.o >> $(dir $(1))build.log 2>&1 \
	  || { tail -40 $(dir $(1))build.log; exit 1; }
endef

# $(1) folder, $(2) extra options, $(3) kind of shared object
# Verilator's makefile does not link again for a newer shared object alone, so the old binary is
# removed first.
define harness_verilate_shared
	@rm -f $(1)lbn_harness
	$(call harness_verilate,$(1),$(HARNESS_VERILATOR_FLAGS) -MAKEFLAGS "VM_GLOBAL_FAST= VM_GLOBAL_SLOW=" $(2),$(call harness_shared_sources,$(3)))
	@test "$(call harness_switches,$(1)Vlbn_tb_top_classes.mk)" = "$(call harness_switches,$(dir $(call harness_shared_object,$(3)))Vlbn_harness_shared_classes.mk)" \
	  || { rm -f $(1)lbn_harness; echo "harness: $(1) and the shared objects were built with different switches"; exit 1; }
endef

# The test runs and the coverage runs share one Verilator build with coverage
# counters, because a second build of eight channels costs more than the counters.
HARNESS_COVERAGE_FLAGS := --coverage-line --coverage-user
HARNESS_BIN := $(HARNESS_OUT)/$(HARNESS_BUILD)/lbn_harness
HARNESS_TRACE_BIN := $(HARNESS_OUT)/trace_$(HARNESS_BUILD)/lbn_harness
HARNESS_FOURSTATE_BIN := $(HARNESS_OUT)/fourstate_$(HARNESS_BUILD)/lbn_harness

.PHONY: harness harness-cov harness-trace harness-fourstate harness-shared harness-build harness-run harness-check-build

harness: $(HARNESS_BIN)
harness-cov: harness
harness-trace: $(HARNESS_TRACE_BIN)
harness-fourstate: $(HARNESS_FOURSTATE_BIN)

harness-check-build:
	@test -f $(HARNESS_BUILD_FILE) || { echo "harness: no file list for build $(HARNESS_BUILD) in rtl/builds or dv/builds"; exit 1; }

$(call harness_shared_object,coverage): $(HARNESS_SHARED_CXX) $(HARNESS_HEADERS)
	$(call harness_shared,$@,$(HARNESS_COVERAGE_FLAGS))

$(call harness_shared_object,trace): $(HARNESS_SHARED_CXX) $(HARNESS_HEADERS)
	$(call harness_shared,$@,--trace)

$(HARNESS_BIN): $(call harness_shared_object,coverage) $(HARNESS_CXX) $(HARNESS_HEADERS) $(HARNESS_RTL_DEPS)
	$(call harness_verilate_shared,$(dir $@),$(HARNESS_COVERAGE_FLAGS),coverage)

$(HARNESS_TRACE_BIN): $(call harness_shared_object,trace) $(HARNESS_CXX) $(HARNESS_HEADERS) $(HARNESS_RTL_DEPS)
	$(call harness_verilate_shared,$(dir $@),--trace,trace)

$(HARNESS_FOURSTATE_BIN): HARNESS_VERILATE = $(FOURSTATE_VERILATE)
$(HARNESS_FOURSTATE_BIN): $(HARNESS_CXX) $(HARNESS_HEADERS) $(HARNESS_RTL_DEPS)
	@test -n "$(FOURSTATE_VERILATE)" || { echo "harness-fourstate: no four-state simulator configured"; exit 1; }
	$(call harness_verilate,$(dir $@),$(HARNESS_FOURSTATE_FLAGS),$(HARNESS_VSOURCES))

# one test, for the test list: make -f dv/harness/harness.mk harness-run HARNESS_TEST=smoke
# [HARNESS_BUILD=no_ecc] [HARNESS_SIM=fourstate]
HARNESS_TEST ?= smoke
HARNESS_PLUSARGS ?=
HARNESS_SIM ?= verilator
HARNESS_FOURSTATE_RUN := $(filter fourstate,$(HARNESS_SIM))
HARNESS_RUN_BIN = $(if $(HARNESS_FOURSTATE_RUN),$(HARNESS_FOURSTATE_BIN),$(HARNESS_BIN))
HARNESS_RUN_TARGET = $(if $(HARNESS_FOURSTATE_RUN),harness-fourstate,harness)
HARNESS_COVERAGE_FILE = $(if $(TEST_OUT),$(TEST_OUT),$(HARNESS_OUT)/logs)/coverage.dat

# Parallel runs of one build share its binary, so the build is locked. The shared objects are
# locked too, and made by the first Verilator build that finds them missing.
harness-shared:
	@mkdir -p $(HARNESS_OUT)
	@flock $(HARNESS_OUT)/.lock_shared_coverage $(MAKE) --no-print-directory -s -f $(HARNESS_MK) \
	  $(call harness_shared_object,coverage)

harness-build: harness-check-build $(if $(HARNESS_FOURSTATE_RUN),,harness-shared)
	@mkdir -p $(HARNESS_OUT)
	@flock $(HARNESS_OUT)/.lock_$(HARNESS_SIM)_$(HARNESS_BUILD) $(MAKE) --no-print-directory -s -f $(HARNESS_MK) \
	  $(HARNESS_RUN_TARGET) HARNESS_BUILD=$(HARNESS_BUILD)

harness-run: harness-build
	@mkdir -p $(dir $(HARNESS_COVERAGE_FILE))
	@echo "BUILD OK"
	@$(HARNESS_RUN_BIN) +test=$(HARNESS_TEST) +seed=$(HARNESS_SEED) +verilator+rand+reset+2 \
	  $(if $(HARNESS_FOURSTATE_RUN),,+verilator+coverage+file+$(HARNESS_COVERAGE_FILE)) $(HARNESS_PLUSARGS)
