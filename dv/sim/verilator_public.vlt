`verilator_config

// Ports of the top-level testbench wrapper without the _i or _o suffix, and
// its per-lane streams. A wildcard for every name would also take the genvar
// of g_lane, and cocotb would then see g_lane as a plain scope, not an array.
public_flat_rw -module "vy_tb_top" -var "jet_t*"
public_flat_rw -module "vy_tb_top" -var "apb_*"
public_flat_rw -module "vy_tb_top" -var "s_t*"

// Ports of the block under the wrapper, read by the lane monitor
public_flat_rw -module "vy_l1t_top" -var "*_i"
public_flat_rw -module "vy_l1t_top" -var "*_ni"
public_flat_rw -module "vy_l1t_top" -var "*_o"

// Package parameters. A package with nothing public is dropped with the
// coverage points of its functions, which the figures then no longer count.
public_flat_rw -module "*_pkg" -var "*"
