[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 20
cover: timeout 600

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -DFORMAL -DVY_NO_ASSERT vy_pkg.sv vy_csa_tree.sv vy_rho_sum.sv vy_rho_sum_check.sv vy_rho_sum_formal.sv --top vy_rho_sum_formal
hierarchy -top vy_rho_sum_formal
proc
flatten
# The passes of prep without its two check passes, because the model
# step runs check on the same netlist.
hierarchy -check -top vy_rho_sum_formal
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
../../rtl/common/vy_csa_tree.sv
../../rtl/tower/vy_rho_sum.sv
../../dv/tests/unit/rho/vy_rho_sum_check.sv
vy_rho_sum_formal.sv
