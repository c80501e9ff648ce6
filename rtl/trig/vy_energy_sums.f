vy_trig_tables_pkg.sv
vy_energy_sums.sv
