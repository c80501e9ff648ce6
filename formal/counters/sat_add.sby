[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
prove: timeout 60
cover: mode cover
cover: depth 1
cover: timeout 60
# Traces come from a simulation of each witness, because the dump of the
# solver takes longer on the larger designs.
vcd_sim on

[engines]
smtbmc yices

[script]
read_slang -DVY_NO_ASSERT vy_sat_add.sv vy_sat_add_formal.sv --top vy_sat_add_formal
hierarchy -top vy_sat_add_formal
proc
flatten
# The passes of prep without its two check passes, because the model
# step runs check on the same netlist.
hierarchy -check -top vy_sat_add_formal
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
../../rtl/common/vy_sat_add.sv
vy_sat_add_formal.sv
