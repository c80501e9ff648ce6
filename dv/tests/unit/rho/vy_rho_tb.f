-F ../../../../rtl/vy_common.f
-F ../../../../rtl/tower/vy_rho.f
vy_rho_sum_check.sv
vy_rho_sum_bind.sv
../../../cover/vy_rho_cover.sv
