[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
timeout 600
# Traces come from a simulation of each witness, because the dump of the
# solver takes longer on the larger designs.
vcd_sim on

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DVY_NO_ASSERT vy_pkg.sv vy_cluster_pkg.sv vy_delay.sv vy_cluster_find.sv vy_cluster_iso_table.sv vy_cluster_rho.sv vy_cluster.sv vy_cluster_rho_formal.sv --top vy_cluster_rho_formal
hierarchy -top vy_cluster_rho_formal
proc
flatten
opt_clean
# The passes of prep without its two check passes, because the model
# step runs check on the same netlist.
hierarchy -check -top vy_cluster_rho_formal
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
../../rtl/clus/vy_cluster_pkg.sv
../../rtl/common/vy_delay.sv
../../rtl/clus/vy_cluster_find.sv
../../rtl/clus/vy_cluster_iso_table.sv
../../rtl/clus/vy_cluster_rho.sv
../../rtl/clus/vy_cluster.sv
vy_cluster_rho_formal.sv
