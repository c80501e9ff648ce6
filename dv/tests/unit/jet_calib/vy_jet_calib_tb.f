-F ../../../../rtl/vy_common.f
-F ../../../../rtl/jet/vy_jet_calib.f
../../../cover/vy_jet_calib_cover.sv
