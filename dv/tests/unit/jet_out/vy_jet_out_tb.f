-F ../../../../rtl/vy_common.f
-F ../../../../rtl/trig/vy_jet_out.f
../../../cover/vy_jet_out_cover.sv
