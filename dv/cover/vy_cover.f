vy_aligner_cover.sv
vy_link_lock_cover.sv
vy_tower_cond_cover.sv
vy_spy_cover.sv
vy_jet_finder_cover.sv
vy_jet_calib_cover.sv
vy_pair_mass_cover.sv
vy_trijet_cover.sv
vy_menu_cover.sv
vy_prescaler_cover.sv
vy_throttle_cover.sv
vy_jet_out_cover.sv
vy_ctrl_cover.sv
vy_cand_sort_cover.sv
vy_cluster_cover.sv
vy_energy_sums_cover.sv
vy_rho_cover.sv
