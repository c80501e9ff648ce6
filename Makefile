# Veery-L1T build and test entry points.

BUILD ?= build
JOBS ?= $(shell nproc)
TOP := vy_l1t_top
TOP_F := rtl/vy_l1t.f
MACRO_MODELS := rtl/common/macro_models/fakeram7_64x256.sv \
                rtl/common/macro_models/fakeram7_256x256.sv

include tools/flow.mk

.PHONY: all lint lint-verilator lint-slang lint-verilator-flops lint-verilator-macros \
        lint-slang-flops lint-slang-macros test test-long model-check elab formal coverage mutants synth clean

all: lint test elab

# LINT
# Each shipped build is linted twice: with storage in flops and with the
# PDK macro wrappers selected. The four runs are independent, so make -j
# runs them side by side (CI runs them beside elab).
lint: lint-verilator lint-slang

lint-verilator: lint-verilator-flops lint-verilator-macros

lint-slang: lint-slang-flops lint-slang-macros

lint-verilator-flops:
	verilator --lint-only -Wall -Irtl/common -F $(TOP_F) --top-module $(TOP)

lint-verilator-macros:
	verilator --lint-only -Wall -Irtl/common -DVY_ASAP7_MACROS $(MACRO_MODELS) \
	  -F $(TOP_F) --top-module $(TOP)

lint-slang-flops:
	slang --quiet -Werror -Irtl/common -F $(TOP_F) --top $(TOP)

lint-slang-macros:
	slang --quiet -Werror -Irtl/common -DVY_ASAP7_MACROS $(MACRO_MODELS) -F $(TOP_F) --top $(TOP)

# TESTS
# JOB_POOL names a pipe of job slots that the test, coverage and mutant
# runners share when CI runs them side by side (see .ci/run). Each still
# keeps to JOBS.
JOB_POOL ?=
POOL_ARG = $(if $(JOB_POOL),--pool $(JOB_POOL))

test: model-check
	python3 dv/sim/run_suite.py --suite ci --jobs $(JOBS) --build $(BUILD)/sim $(POOL_ARG)

test-long:
	python3 dv/sim/run_suite.py --suite long --jobs $(JOBS) --build $(BUILD)/sim-long

# The register map check reads another tree when VY_REGMAP_ROOT is set, so
# the variable is cleared here and the check always reads this one.
model-check:
	unset VY_REGMAP_ROOT; python3 -m pytest -q dv/model

# COVERAGE
# The ci suite again under Verilator for line and branch coverage and the
# cover points of the test plan; fails on a failed test or build, below the
# 90% targets and on any cover point not hit and not excluded.
coverage:
	python3 dv/sim/coverage.py --suite ci --jobs $(JOBS) --build $(BUILD)/coverage $(POOL_ARG)

# FORMAL
# Every proof and cover task of every configuration; a failed or undecided
# task fails the target. The configurations run side by side under one job
# limit, and each prints its log when it ends and leaves its verdict in
# $(BUILD)/formal/NAME.result for the summary.
FORMAL_SBY := $(sort $(wildcard formal/*/*.sby))
FORMAL_NAMES := $(basename $(notdir $(FORMAL_SBY)))

formal:
	@test -n "$(FORMAL_SBY)" || { echo "no formal configuration"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@rm -f $(addprefix $(BUILD)/formal/,$(addsuffix .result,$(FORMAL_NAMES)))
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O $(addprefix formal-config-,$(FORMAL_NAMES)) || true
	@failed=; for name in $(FORMAL_NAMES); do \
	  result=$$(cat $(BUILD)/formal/$$name.result 2>/dev/null || echo "FAIL (no result)"); \
	  echo "formal $$name: $$result"; \
	  test "$$result" = PASS || failed="$$failed $$name"; \
	done; \
	test -z "$$failed" || { echo "FAIL: formal configurations failed:$$failed"; exit 1; }

formal-config-%:
	@config=$(filter %/$*.sby,$(FORMAL_SBY)); \
	if (cd $$(dirname $$config) && sby -f --prefix $(abspath $(BUILD))/formal/$* $*.sby); then \
	  echo PASS > $(BUILD)/formal/$*.result; \
	else \
	  echo "FAIL (exit $$?)" > $(BUILD)/formal/$*.result; exit 1; \
	fi

# MUTANTS
# Every row of the table, each on a copy of the tree against its own test.
# The times of make test in the same BUILD, when there, put the longest
# tests first. MUTANT_BASELINES names the build folder of a make test of
# the same tree (CI sets it): a test whose runs all passed there on an
# identical tree is not run again as a baseline.
MUTANT_BASELINES ?=

mutants:
	python3 scripts/mutants/run.py --jobs $(JOBS) --build $(BUILD)/mutants --times $(BUILD)/sim \
	  $(POOL_ARG) $(if $(MUTANT_BASELINES),--baselines $(MUTANT_BASELINES))

# SIGN-OFF (outside CI)
# equiv proves each routed unit netlist equal to the RTL (EQUIV_NETLISTS,
# EQUIV_UNITS); gls runs the netlist test and the start from unknown state on
# the netlist of make synth with the same BUILD.
include tools/equiv.mk
include tools/gls.mk

# ELABORATION CHECK
elab:
	@mkdir -p $(BUILD)/elab
	$(call elab_cmd,$(TOP),$(TOP_F))

# SYNTHESIS (outside CI)
synth:
	$(call synth_cmd)

# LAYOUT (outside CI)
# Each unit of the top alone, or UNIT=name for one.
.PHONY: pnr
pnr:
	$(call pnr_cmd)

clean:
	rm -rf $(BUILD)
