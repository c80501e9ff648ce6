vy_trijet_sum.sv
vy_trijet_max.sv
vy_trijet.sv
