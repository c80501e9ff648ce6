-F ../../../rtl/vy_l1t.f
tb/vy_tb_top.sv
-F ../../cover/vy_cover.f
