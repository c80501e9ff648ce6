-F ../../../../rtl/vy_common.f
-F ../../../../rtl/trig/vy_pair_mass.f
