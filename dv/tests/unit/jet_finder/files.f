-F ../../../../rtl/vy_common.f
-F ../../../../rtl/jet/vy_jet_finder.f
../../../cover/vy_jet_finder_cover.sv
