# Veery-L1T build and test entry points.

BUILD ?= build
JOBS ?= $(shell nproc)
TOP := vy_l1t_top
TOP_F := rtl/vy_l1t.f
MACRO_MODELS := rtl/common/macro_models/fakeram7_64x256.sv \
                rtl/common/macro_models/fakeram7_256x256.sv

include tools/flow.mk

# JOB POOL
# JOB_POOL names a folder of job slots (dv/sim/slots.py) that every target
# draws on when CI runs them side by side (see .ci/run). The runners take a
# slot for each job and still keep to JOBS. SLOT runs one command in a slot,
# or runs it directly without a pool.
JOB_POOL ?=
POOL_ARG = $(if $(JOB_POOL),--pool $(JOB_POOL))
SLOT = $(if $(JOB_POOL),python3 $(CURDIR)/dv/sim/slots.py run $(abspath $(JOB_POOL)) --)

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
	$(SLOT) verilator --lint-only -Wall -Irtl/common -F $(TOP_F) --top-module $(TOP)

lint-verilator-macros:
	$(SLOT) verilator --lint-only -Wall -Irtl/common -DVY_ASAP7_MACROS $(MACRO_MODELS) \
	  -F $(TOP_F) --top-module $(TOP)

lint-slang-flops:
	$(SLOT) slang --quiet -Werror -Irtl/common -F $(TOP_F) --top $(TOP)

lint-slang-macros:
	$(SLOT) slang --quiet -Werror -Irtl/common -DVY_ASAP7_MACROS $(MACRO_MODELS) -F $(TOP_F) --top $(TOP)

# TESTS
test: model-check
	python3 dv/sim/run_suite.py --suite ci --jobs $(JOBS) --build $(BUILD)/sim $(POOL_ARG)

test-long:
	python3 dv/sim/run_suite.py --suite long --jobs $(JOBS) --build $(BUILD)/sim-long

# The register map check reads another tree when VY_REGMAP_ROOT is set, so
# the variable is cleared here and the check always reads this one.
model-check:
	unset VY_REGMAP_ROOT; $(SLOT) python3 -m pytest -q dv/model

# COVERAGE
# The ci suite again under Verilator for line and branch coverage and the
# cover points of the test plan; fails on a failed test or build, below the
# 90% targets and on any cover point not hit and not excluded.
coverage:
	python3 dv/sim/coverage.py --suite ci --jobs $(JOBS) --build $(BUILD)/coverage $(POOL_ARG)

# FORMAL
# Every task of every configuration, each one SymbiYosys run of one process
# at a time, so that a task holds exactly one job slot. The make jobserver
# is hidden from it for the same reason. Each task runs in a folder under
# one named for its task (prove/NAME_prove), because two tasks of one
# configuration in one folder share a status database, whose creation can
# fail when both start in the same moment. The tasks that took longest in the
# last run in the same BUILD start first, and new ones ahead of them. Each
# task prints its log when it ends and leaves its verdict in
# $(BUILD)/formal/NAME_TASK.result, and a failed or undecided task fails the
# target.
FORMAL_SBY := $(sort $(wildcard formal/*/*.sby))
FORMAL_NAMES := $(basename $(notdir $(FORMAL_SBY)))
FORMAL_DIR = $(abspath $(BUILD))/formal

# NAME.TASK for every task in the [tasks] section of every configuration
FORMAL_TASKS = $(shell awk 'FNR == 1 { name = FILENAME; sub(/.*\//, "", name); sub(/\.sby$$/, "", name) } \
  /^\[/ { listing = ($$0 == "[tasks]"); next } \
  listing && NF { task = $$1; sub(/:$$/, "", task); print name "." task }' $(FORMAL_SBY))

# The tasks, longest first by the time in the status file of the last run
formal_order = $(shell for task in $(1); do \
  seconds=$$(cut -d' ' -f3 $(FORMAL_DIR)/$${task##*.}/$$(echo $$task | tr . _)/status 2>/dev/null); \
  case "$$seconds" in (''|*[!0-9]*) seconds=1000000 ;; esac; \
  echo "$$seconds $$task"; done | sort -s -k1,1nr | cut -d' ' -f2)

# Verdict of every configuration in $(1) from the results of its tasks
define formal_summary
failed=; for name in $(1); do \
  result=; count=0; \
  for task in $$(echo "$(FORMAL_TASKS)" | tr ' ' '\n' | grep "^$$name\." ); do \
    count=$$((count + 1)); \
    verdict=$$(cat $(BUILD)/formal/$$(echo $$task | tr . _).result 2>/dev/null || echo "FAIL (no result)"); \
    test "$$verdict" = PASS || result="$$result$${result:+, }$${task#$$name.} $$verdict"; \
  done; \
  test "$$count" -gt 0 || result="FAIL (no task)"; \
  echo "formal $$name: $${result:-PASS}"; \
  test -z "$$result" || failed="$$failed $$name"; \
done; \
test -z "$$failed" || { echo "FAIL: formal configurations failed:$$failed"; exit 1; }
endef

formal:
	@test -n "$(FORMAL_SBY)" || { echo "no formal configuration"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@rm -f $(patsubst %,$(BUILD)/formal/%.result,$(subst .,_,$(FORMAL_TASKS)))
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O \
	  $(addprefix formal-task-,$(call formal_order,$(FORMAL_TASKS))) || true
	@$(call formal_summary,$(FORMAL_NAMES))

formal-config-%:
	@test -n "$(filter %/$*.sby,$(FORMAL_SBY))" || { echo "no formal configuration $*"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@rm -f $(patsubst %,$(BUILD)/formal/%.result,$(subst .,_,$(filter $*.%,$(FORMAL_TASKS))))
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O \
	  $(addprefix formal-task-,$(call formal_order,$(filter $*.%,$(FORMAL_TASKS)))) || true
	@$(call formal_summary,$*)

formal_config = $(filter %/$(basename $(1)).sby,$(FORMAL_SBY))

formal-task-%:
	@mkdir -p $(BUILD)/formal
	@result=$(BUILD)/formal/$(subst .,_,$*).result; \
	rm -f $$result; \
	test -n "$(call formal_config,$*)" || { echo "FAIL (no configuration)" > $$result; exit 1; }; \
	if (cd $(dir $(call formal_config,$*)) && $(SLOT) env -u MAKEFLAGS -u MFLAGS \
	      sby -f -j 1 --prefix $(FORMAL_DIR)/$(patsubst .%,%,$(suffix $*))/$(basename $*) $(notdir $(call formal_config,$*)) \
	      $(patsubst .%,%,$(suffix $*))); then \
	  if grep -q '^PASS' $(FORMAL_DIR)/$(patsubst .%,%,$(suffix $*))/$(subst .,_,$*)/status 2>/dev/null; then \
	    echo PASS > $$result; \
	  else \
	    echo "FAIL (no PASS status)" > $$result; exit 1; \
	  fi; \
	else \
	  echo "FAIL (exit $$?)" > $$result; exit 1; \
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
# With a pool, the check runs whole in one slot.
elab:
ifneq ($(JOB_POOL),)
	@$(SLOT) $(MAKE) --no-print-directory elab JOB_POOL=
else
	@mkdir -p $(BUILD)/elab
	$(call elab_cmd,$(TOP),$(TOP_F))
endif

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
