LAYOUT_TOOL := laypnr
PNR_CONFIG := syn/pnr/config.mk

# lines of the constraints that synthesis could not run, $(1) synthesis log
synth_sdc_warnings = grep '^Warning: \[SDC-' $(1)

# stock flow folders, $(1) top, $(2) work folder
pnr_flow_results = $(abspath $(2))/results/$(PLATFORM)/$(1)/base
pnr_flow_reports = $(abspath $(2))/reports/$(PLATFORM)/$(1)/base

# layout through the stock flow, $(1) top, $(2) netlist, $(3) work folder, $(4) cores
# The netlist and SDC are copied in as the synthesis results and held with -o,
# because the flow would otherwise start over from synthesis on every call.
pnr_run = mkdir -p $(call pnr_flow_results,$(1),$(3)) && \
	cp -p $(abspath $(2)) $(call pnr_flow_results,$(1),$(3))/1_2_yosys.v && \
	cp -p $(abspath $(SDC_FILE)) $(call pnr_flow_results,$(1),$(3))/1_2_yosys.sdc && \
	MAKEFLAGS= $(MAKE) --no-print-directory -C $(3) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(abspath $(3)) \
		PNR_TOP=$(1) PNR_NETLIST=$(abspath $(2)) \
		OPENROAD_EXE=$$(command -v $(LAYOUT_TOOL)) NUM_CORES=$(4) \
		-o $(call pnr_flow_results,$(1),$(3))/1_2_yosys.v \
		-o $(call pnr_flow_results,$(1),$(3))/1_2_yosys.sdc \
		finish
