SYNTH_TOOL := gatesyn
FOURSTATE_TOOL := poppy
TEAM_TOOLS := gatesyn poppy eqcheck laypnr

# Drop the banner and input notes that every synthesis tool run prints.
synth_tool_filter = { grep -v -e '^generated-by:' -e '\[BASE-00[89]\]' || true; }

# elaboration check, $(1) top, $(2) file list
# The clock gate wrapper is the one module allowed to hold a latch.
ELAB_TRUSTED = $(MACRO_MODEL_FILES) $(PLATFORM_CLOCK_GATE_MODEL)
elab_run = $(SYNTH_TOOL) lint --top $(1) -F $(2) --rules chip --no-latches \
	--blackbox $(CLOCK_GATE_MODULE) $(addprefix --ours ,$(ELAB_TRUSTED)) 2>&1 | $(synth_tool_filter)

# four-state simulation, $(1) run folder, $(2) top, $(3) file lists, $(4) defines, $(5) seed, $(6) plusargs
fourstate_options = --top $(2) $(addprefix -F ,$(abspath $(3))) $(addprefix +define+,$(4))
fourstate_build = cd $(1) && $(FOURSTATE_TOOL) sim --lint-only $(fourstate_options)
fourstate_run = cd $(1) && $(FOURSTATE_TOOL) sim $(fourstate_options) --seed $(5) +seed=$(5) $(6)

# C++ harness builds, with Verilator's options
FOURSTATE_VERILATE = $(FOURSTATE_TOOL) verilate

# synthesis, $(1) top, $(2) file list, $(3) output folder, $(4) extra -G or +define+ words,
# $(5) modules kept with the ports of the text
synth_run = SYNTH_TOP='$(1)' SYNTH_FILELIST='$(abspath $(2))' SYNTH_OUT='$(abspath $(3))' \
	SYNTH_EXTRA='$(4)' SYNTH_KEEP='$(5)' SYNTH_LIBS='$(SLOW_LIB_FILES)' SYNTH_SDC='$(abspath $(SDC_FILE))' \
	SYNTH_DONT_USE='$(DONT_USE_CELLS)' SYNTH_RESETS='$(RESET_PORTS)' SYNTH_THREADS='$(SYNTH_THREADS)' \
	$(SYNTH_TOOL) $(abspath tools/synth.tcl)

# presence and versions
tools_check = for tool in $(TEAM_TOOLS); do \
		command -v $$tool > /dev/null || { echo "$$tool is not installed"; exit 1; }; \
		printf '%-8s ' $$tool; $$tool --version 2>&1 | head -n 1; \
	done; \
	test -d $(PLATFORM_DIR) || { echo "no platform folder $(PLATFORM_DIR)"; exit 1; }

# a changed copy of the tree proved equal to the tree, $(1) top, $(2) copy, $(3) work folder
equiv_copy_run = bash tools/equiv_copy '$(1)' '$(abspath $(2))' '$(abspath $(3))' '$(SLOW_LIB_FILES)'

include tools/pnr.mk
