pkg/vy_pkg.sv
common/vy_ram_1p.sv
common/vy_ram_1r1w.sv
common/vy_sync2.sv
common/vy_rst_sync.sv
common/vy_init_sweep.sv
common/vy_csa_tree.sv
common/vy_popcount.sv
common/vy_sort_row.sv
common/vy_sort_merge.sv
common/vy_delay.sv
common/vy_table_port.sv
common/vy_sat_add.sv
