-F ../../../../rtl/vy_common.f
-F ../../../../rtl/ctrl/vy_ctrl.f
../../../cover/vy_ctrl_cover.sv
