vy_mass_tables_pkg.sv
vy_pair_mass_pair.sv
vy_pair_mass_windows.sv
vy_pair_mass.sv
