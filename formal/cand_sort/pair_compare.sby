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

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DVY_NO_ASSERT vy_pkg.sv vy_popcount.sv vy_sort_row.sv vy_sort_merge.sv vy_cand_sort.sv vy_cand_sort_formal.sv --top vy_cand_sort_formal
hierarchy -top vy_cand_sort_formal
proc
flatten
opt_clean
prep -top vy_cand_sort_formal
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
