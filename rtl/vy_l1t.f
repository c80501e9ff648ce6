-F vy_common.f
-F link/vy_link.f
-F tower/vy_tower.f
-F jet/vy_jet.f
-F clus/vy_clus.f
-F trig/vy_trig.f
-F ctrl/vy_ctrl.f
top/vy_l1t_top.sv
