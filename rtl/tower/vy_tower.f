vy_tower_pkg.sv
vy_tower_mask.sv
vy_hot_tower.sv
vy_tower_cond.sv
-F vy_spy.f
-F vy_rho.f
