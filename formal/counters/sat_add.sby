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

[engines]
smtbmc yices

[script]
read_slang -DVY_NO_ASSERT vy_sat_add.sv vy_sat_add_formal.sv --top vy_sat_add_formal
hierarchy -top vy_sat_add_formal
proc
flatten
prep -top vy_sat_add_formal
prove: select -assert-min 1 t:$assert t:$check r:FLAVOR=assert %i %u
cover: select -assert-min 1 t:$cover t:$check r:FLAVOR=cover %i %u

[files]
../../rtl/common/vy_assert.svh
../../rtl/common/vy_sat_add.sv
vy_sat_add_formal.sv
