vy_rho_sum.sv
vy_rho.sv
