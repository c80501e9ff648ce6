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
	@laypnr --version
	@eqcheck --version

# Synthesis at the ASAP7 slow corner, then hold of its netlist at the fast
# corner in laypnr (gatesyn times setup only), with the per-instance summary.
SYNTH_DIR = $(BUILD)/synth
PNR_TOOL := laypnr
define synth_cmd
	@mkdir -p $(SYNTH_DIR)
	$(ELAB_TOOL) tools/synth.tcl $(SYNTH_DIR) > $(SYNTH_DIR)/run.log 2>&1 \
	  || { tail -n 40 $(SYNTH_DIR)/run.log; exit 1; }
	@grep -h "FLOW-04[0-2]" $(SYNTH_DIR)/run.log | cut -c 1-200
	SYNTH_DIR=$(SYNTH_DIR) SYNTH_TOP=$(TOP) $(PNR_TOOL) -exit tools/synth_hold.tcl \
	  > $(SYNTH_DIR)/hold.log 2>&1 || { tail -n 40 $(SYNTH_DIR)/hold.log; exit 1; }
	python3 tools/synth_summary.py $(SYNTH_DIR) > $(SYNTH_DIR)/summary.txt \
	  || { cat $(SYNTH_DIR)/summary.txt; exit 1; }
	@cat $(SYNTH_DIR)/summary.txt
endef

# Layout unit by unit: gatesyn, then laypnr under the stock flow with
# syn/config.mk. UNIT=name picks one unit. Every unit is tried, and the table
# fails on a unit that did not finish or missed a target.
PNR_UNITS := vy_link_rx vy_aligner vy_tower_cond vy_rho vy_spy vy_jet_out vy_menu \
             vy_throttle vy_ctrl vy_jet_finder vy_jet_calib vy_jet_sort \
             vy_energy_sums vy_pair_mass vy_trijet vy_cluster vy_cand_sort
PNR_THREADS ?= 4
define pnr_cmd
	@mkdir -p $(BUILD)/pnr
	@status=0; for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  tools/pnr_unit.sh $$unit $(BUILD) $(PNR_THREADS) || status=1; \
	done; \
	python3 scripts/layout_report.py $(BUILD)/pnr $(or $(UNIT),$(PNR_UNITS)) \
	  > $(BUILD)/pnr/summary.txt; report=$$?; \
	cat $(BUILD)/pnr/summary.txt; \
	test $$report -eq 0 -a $$status -eq 0
endef
