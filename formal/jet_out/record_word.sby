[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
prove: timeout 600
cover: mode cover
cover: depth 28
cover: timeout 600
# Traces come from a simulation of each witness, because the dump of the
# solver takes longer on the larger designs.
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DVY_NO_ASSERT vy_pkg.sv vy_ram_1p.sv vy_jet_out_rho.sv vy_jet_out.sv vy_jet_out_formal.sv --top vy_jet_out_formal
hierarchy -top vy_jet_out_formal
proc
flatten
# The passes of prep without its two check passes, because the model
# step runs check on the same netlist.
hierarchy -check -top vy_jet_out_formal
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
../../rtl/common/vy_ram_1p.sv
../../rtl/trig/vy_jet_out_rho.sv
../../rtl/trig/vy_jet_out.sv
vy_jet_out_formal.sv
