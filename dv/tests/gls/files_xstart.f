../../../rtl/common/macro_models/fakeram7_64x256.sv
../../../rtl/common/macro_models/fakeram7_256x256.sv
../../../rtl/pkg/vy_pkg.sv
../../../rtl/pkg/vy_reg_pkg.sv
vy_tb_xstart.sv
