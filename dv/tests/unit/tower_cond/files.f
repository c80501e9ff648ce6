-F ../../../../rtl/vy_common.f
-F ../../../../rtl/tower/vy_tower.f
../../../cover/vy_tower_cond_cover.sv
../../../cover/vy_spy_cover.sv
