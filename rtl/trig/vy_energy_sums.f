vy_trig_tables_pkg.sv
vy_mht_direction.sv
vy_energy_sums.sv
