[tasks]
prove

[options]
prove: mode prove
prove: depth 1

[engines]
smtbmc yices

[script]
read_slang -DVY_NO_ASSERT vy_sat_add.sv vy_sat_add_formal.sv --top vy_sat_add_formal
hierarchy -top vy_sat_add_formal
proc
flatten
prep -top vy_sat_add_formal

[files]
../../rtl/common/vy_assert.svh
../../rtl/common/vy_sat_add.sv
vy_sat_add_formal.sv
