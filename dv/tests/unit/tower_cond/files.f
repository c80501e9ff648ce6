-F ../../../../rtl/vy_common.f
-F ../../../../rtl/tower/vy_tower.f
