[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
prove: timeout 600
cover: mode cover
cover: depth 16
cover: timeout 600
# Traces come from a simulation of each witness, because the dump of the
# solver takes longer on the larger designs.
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DVY_NO_ASSERT vy_pkg.sv vy_mass_tables_pkg.sv vy_delay.sv vy_popcount.sv vy_csa_tree.sv vy_pair_mass_pair.sv vy_pair_mass_windows.sv vy_pair_mass.sv vy_trijet_sum.sv vy_trijet_max.sv vy_trijet.sv vy_trijet_reset_formal.sv --top vy_trijet_reset_formal
hierarchy -top vy_trijet_reset_formal
proc
flatten
opt_clean
# The passes of prep without its two check passes, because the model
# step runs check on the same netlist.
hierarchy -check -top vy_trijet_reset_formal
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
../../rtl/trig/vy_mass_tables_pkg.sv
../../rtl/common/vy_delay.sv
../../rtl/common/vy_popcount.sv
../../rtl/common/vy_csa_tree.sv
../../rtl/trig/vy_pair_mass_pair.sv
../../rtl/trig/vy_pair_mass_windows.sv
../../rtl/trig/vy_pair_mass.sv
../../rtl/trig/vy_trijet_sum.sv
../../rtl/trig/vy_trijet_max.sv
../../rtl/trig/vy_trijet.sv
vy_trijet_reset_formal.sv
