[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
prove: timeout 900
cover: mode cover
cover: depth 70
cover: timeout 600
# Traces come from a simulation of each witness, because the dump of the
# solver takes longer on the larger designs.
vcd_sim on

[engines]
# yices takes about six times as long on the induction step
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DVY_NO_ASSERT vy_pkg.sv vy_reg_pkg.sv vy_sat_add.sv vy_ctrl_counters.sv vy_ctrl_counters_formal.sv --top vy_ctrl_counters_formal
hierarchy -top vy_ctrl_counters_formal
proc
flatten
# The passes of prep without its two check passes, because the model
# step runs check on the same netlist.
hierarchy -check -top vy_ctrl_counters_formal
proc
future
opt_expr -keepdc
opt_clean
opt -noff -keepdc
wreduce -keepdc
opt_clean
memory_collect
opt -noff -keepdc -fast
sort
prove: select -assert-min 1 t:$assert t:$check r:FLAVOR=assert %i %u
cover: select -assert-min 1 t:$cover t:$check r:FLAVOR=cover %i %u

[files]
../../rtl/common/vy_assert.svh
../../rtl/pkg/vy_pkg.sv
../../rtl/pkg/vy_reg_pkg.sv
../../rtl/common/vy_sat_add.sv
../../rtl/ctrl/vy_ctrl_counters.sv
vy_ctrl_counters_formal.sv
