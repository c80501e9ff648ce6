# Equivalence of unit netlists against the RTL with eqcheck, and the
# gate-level runs of the top with Poppy.

EQUIV_NETLISTS ?= $(BUILD)/pnr
EQUIV_UNITS ?= vy_link_rx vy_aligner vy_tower_cond vy_rho vy_spy vy_jet_finder vy_jet_calib vy_jet_sort \
               vy_energy_sums vy_pair_mass vy_trijet vy_menu vy_throttle vy_jet_out vy_ctrl \
               vy_cluster vy_cand_sort
EQUIV_BUDGETS ?=
EQUIV_JOBS ?= 1
EQUIV_DIR = $(BUILD)/equiv

equiv:
	python3 tools/equiv.py --netlists $(EQUIV_NETLISTS) --build $(EQUIV_DIR) --jobs $(EQUIV_JOBS) \
	  $(foreach b,$(EQUIV_BUDGETS),--budget $(b)) $(EQUIV_UNITS)

# Synthesized netlists of single units, laid out as the layout flow writes
# them, to try the equivalence flow before routed netlists exist:
#   make equiv-units EQUIV_UNITS="vy_menu vy_throttle"
#   make equiv EQUIV_NETLISTS=$(BUILD)/units EQUIV_UNITS="vy_menu vy_throttle"
UNIT_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
UNIT_LIBS = $(addprefix --lib $(UNIT_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz fakeram7_64x256.lib fakeram7_256x256.lib)
UNIT_DONT_USE = $(foreach p,*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*,--dont-use '$(p)')

equiv-units:
	@set -e; for unit in $(EQUIV_UNITS); do \
	  dir=$(BUILD)/units/$$unit; rm -rf $$dir; mkdir -p $$dir/final; \
	  echo "synthesis of $$unit"; \
	  gatesyn --top $$unit $(UNIT_LIBS) --sdc syn/vy_l1t.sdc --same-polarity --threads 2 \
	    --stages $$dir/stages $(UNIT_DONT_USE) -I rtl/common -D VY_ASAP7_MACROS=1 -F $(TOP_F) \
	    -o $$dir/final/$$unit.v > $$dir/synth.log 2>&1 || { tail -n 20 $$dir/synth.log; exit 1; }; \
	  grep -h "FLOW-040" $$dir/synth.log | cut -c 1-160; \
	  touch $$dir/DONE; \
	done

.PHONY: equiv equiv-units
