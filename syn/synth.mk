# ASAP7 at the slow corner, RVT cells

PLATFORM := asap7
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
PLATFORM_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM

SLOW_CELL_LIBS := \
	$(PLATFORM_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(PLATFORM_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(PLATFORM_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(PLATFORM_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(PLATFORM_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# The macro's Liberty file is in ns and must follow the cells, whose first file sets ps.
MACRO_LIBS := $(PLATFORM_LIB_DIR)/fakeregfile_64x64.lib

SLOW_LIB_FILES := $(SLOW_CELL_LIBS) $(MACRO_LIBS)

# The platform also bars ICG cells, but lbn_clock_gate places ICGx1 by hand.
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF*

CLOCK_GATE_MODULE := lbn_clock_gate
PLATFORM_CLOCK_GATE_MODEL := $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v

SDC_FILE := syn/lbn.sdc
RESET_PORTS := rst_n presetn

# The channel's units keep their ports through synthesis and layout, so that the routed
# channel is proved unit by unit. The flat channel was too large for one proof.
KEPT_UNITS_lbn_channel := lbn_ingress lbn_txn_queue lbn_bank_engine lbn_datapath lbn_maint lbn_chan_regs
