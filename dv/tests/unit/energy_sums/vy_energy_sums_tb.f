-F ../../../../rtl/vy_common.f
-F ../../../../rtl/trig/vy_energy_sums.f
../../../cover/vy_energy_sums_cover.sv
