-F ../../../../rtl/vy_common.f
-F ../../../../rtl/trig/vy_menu.f
../../../cover/vy_menu_cover.sv
../../../cover/vy_prescaler_cover.sv
