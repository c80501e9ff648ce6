-F ../../../../rtl/vy_common.f
-F ../../../../rtl/trig/vy_throttle.f
../../../cover/vy_throttle_cover.sv
