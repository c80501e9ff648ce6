-F vy_energy_sums.f
-F vy_pair_mass.f
-F vy_trijet.f
-F vy_menu.f
-F vy_throttle.f
-F vy_jet_out.f
