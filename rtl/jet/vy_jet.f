-F vy_jet_finder.f
-F vy_jet_calib.f
-F vy_jet_sort.f
