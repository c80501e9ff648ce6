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

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DVY_NO_ASSERT vy_pkg.sv vy_ram_1p.sv vy_jet_out.sv vy_jet_out_formal.sv --top vy_jet_out_formal
hierarchy -top vy_jet_out_formal
proc
flatten
prep -top vy_jet_out_formal
prove: select -assert-min 1 t:$assert t:$check r:FLAVOR=assert %i %u
cover: select -assert-min 1 t:$cover t:$check r:FLAVOR=cover %i %u

[files]
../../rtl/common/vy_assert.svh
../../rtl/pkg/vy_pkg.sv
../../rtl/common/vy_ram_1p.sv
../../rtl/trig/vy_jet_out.sv
vy_jet_out_formal.sv
