# Tool commands of the flow. Everything that names the simulator, synthesis,
# the router or the equivalence checker by product lives in this folder.

ELAB_TOOL := gatesyn
SIM_TOOL := poppy

# Structural check of the whole design: no latch, no combinational loop, no
# undriven or multiply driven net.
define elab_cmd
	$(ELAB_TOOL) lint --top $(1) --rules chip --no-latches --portable \
	  -I rtl/common -F $(2) > $(BUILD)/elab/$(1).log 2>&1 \
	  || { cat $(BUILD)/elab/$(1).log; exit 1; }
	@tail -n 3 $(BUILD)/elab/$(1).log
endef

tool-versions:
	@$(ELAB_TOOL) --version
	@$(SIM_TOOL) --version 2>&1 | head -n 1

# Synthesis at the ASAP7 slow corner, with the per-instance slack summary.
SYNTH_DIR = $(BUILD)/synth
define synth_cmd
	@mkdir -p $(SYNTH_DIR)
	$(ELAB_TOOL) tools/synth.tcl $(SYNTH_DIR) > $(SYNTH_DIR)/run.log 2>&1 \
	  || { tail -n 40 $(SYNTH_DIR)/run.log; exit 1; }
	@grep -h "FLOW-04[0-2]" $(SYNTH_DIR)/run.log | cut -c 1-200
	python3 tools/synth_summary.py $(SYNTH_DIR) | tee $(SYNTH_DIR)/summary.txt
endef
