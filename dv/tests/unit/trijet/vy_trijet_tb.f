-F ../../../../rtl/vy_common.f
-F ../../../../rtl/trig/vy_trijet.f
../../../cover/vy_trijet_cover.sv
