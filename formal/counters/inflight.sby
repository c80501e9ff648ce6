[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
prove: timeout 300
cover: mode cover
cover: depth 90
cover: timeout 1200

[engines]
smtbmc yices

[script]
read_slang -DVY_NO_ASSERT vy_pkg.sv vy_reg_pkg.sv vy_ctrl_stage.sv vy_ctrl_stage_formal.sv --top vy_ctrl_stage_formal
hierarchy -top vy_ctrl_stage_formal
proc
flatten
prep -top vy_ctrl_stage_formal
prove: select -assert-min 1 t:$assert t:$check r:FLAVOR=assert %i %u
cover: select -assert-min 1 t:$cover t:$check r:FLAVOR=cover %i %u

[files]
../../rtl/common/vy_assert.svh
../../rtl/pkg/vy_pkg.sv
../../rtl/pkg/vy_reg_pkg.sv
../../rtl/ctrl/vy_ctrl_stage.sv
vy_ctrl_stage_formal.sv
