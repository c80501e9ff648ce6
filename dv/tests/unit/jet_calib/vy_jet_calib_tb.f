-F ../../../../rtl/vy_common.f
-F ../../../../rtl/jet/vy_jet_calib.f
