# Gate-level runs of the synthesized top on Poppy: the netlist test of
# dv/tests/gls and the start from unknown state. The netlist comes from
# make synth with the same BUILD.

GLS_NETLIST ?= $(BUILD)/synth/$(TOP).v
GLS_DIR = $(BUILD)/gls

gls:
	@rc=0; \
	tools/run_gls.sh xstart $(GLS_NETLIST) $(GLS_DIR)/xstart || rc=1; \
	tools/run_gls.sh e2e $(GLS_NETLIST) $(GLS_DIR)/e2e || rc=1; \
	exit $$rc

.PHONY: gls
