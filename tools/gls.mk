# a laid-out netlist proved equal to its synthesis and to the tree, $(1) top, $(2) netlist, $(3) synthesis folder,
# $(4) work folder, $(5) kept units, each proved alone before the top is proved with them as black boxes
EQUIV_BUDGET_S ?= 3600
EQUIV_THREADS ?= 2
equiv_netlist_run = bash tools/equiv_netlist '$(1)' '$(abspath $(2))' '$(abspath $(3))' '$(abspath $(4))' \
	'$(SLOW_LIB_FILES)' '$(EQUIV_CLOCKS)' '$(EQUIV_RESETS)' '$(EQUIV_BUDGET_S)' '$(EQUIV_THREADS)' '$(5)'

# four-state run of a netlist from X, $(1) run folder, $(2) top, $(3) files
# Without specify blocks the cell models are zero-delay, and no timing check fires.
gls_fourstate_run = cd $(1) && $(FOURSTATE_TOOL) sim --top $(2) -nospecify $(abspath $(3)) --seed 1
