[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 18
prove: timeout 120
cover: timeout 180
# Traces come from a simulation of each witness, because the dump of the
# solver takes longer on the larger designs.
vcd_sim on

[engines]
smtbmc --nomem yices

[script]
read_slang -DVY_NO_ASSERT vy_pkg.sv vy_link_pkg.sv vy_link_fifo.sv vy_link_rx.sv vy_link_lane.sv vy_link_lock.sv vy_link_store.sv vy_aligner.sv vy_link_fifo_formal.sv --top vy_link_fifo_formal
hierarchy -top vy_link_fifo_formal
proc
flatten
setundef -undriven -anyseq
# The passes of prep without its two check passes, because the model
# step runs check on the same netlist.
hierarchy -check -top vy_link_fifo_formal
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
../../rtl/link/vy_link_pkg.sv
../../rtl/link/vy_link_fifo.sv
../../rtl/link/vy_link_rx.sv
../../rtl/link/vy_link_lane.sv
../../rtl/link/vy_aligner.sv
../aligner/vy_link_lock.sv
../aligner/vy_link_store.sv
../common/vy_aligner_instance.svh
vy_link_fifo_formal.sv
