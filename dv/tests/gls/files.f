../../../rtl/common/macro_models/fakeram7_64x256.sv
../../../rtl/common/macro_models/fakeram7_256x256.sv
../../../rtl/pkg/vy_pkg.sv
../top/tb/vy_tb_top.sv
