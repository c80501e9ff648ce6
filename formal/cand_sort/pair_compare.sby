[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
prove: timeout 300
cover: mode cover
cover: depth 3
cover: timeout 300
# Traces come from a simulation of each witness, because the dump of the
# solver takes longer on the larger designs.
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DVY_NO_ASSERT vy_pkg.sv vy_popcount.sv vy_sort_row.sv vy_sort_merge.sv vy_cand_sort.sv vy_cand_sort_formal.sv --top vy_cand_sort_formal
hierarchy -top vy_cand_sort_formal
proc
flatten
opt_clean
# The passes of prep without its two check passes, because the model
# step runs check on the same netlist.
hierarchy -check -top vy_cand_sort_formal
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
../../rtl/common/vy_popcount.sv
../../rtl/common/vy_sort_row.sv
../../rtl/common/vy_sort_merge.sv
../../rtl/clus/vy_cand_sort.sv
vy_cand_sort_formal.sv
