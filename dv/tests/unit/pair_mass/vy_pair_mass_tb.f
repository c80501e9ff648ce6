-F ../../../../rtl/vy_common.f
-F ../../../../rtl/trig/vy_pair_mass.f
../../../cover/vy_pair_mass_cover.sv
