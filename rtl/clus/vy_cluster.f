vy_cluster_pkg.sv
vy_cluster_find.sv
vy_cluster_iso_table.sv
vy_cluster_rho.sv
vy_cluster.sv
