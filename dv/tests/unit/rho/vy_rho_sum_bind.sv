// Reference sum bound into every pile-up sum unit.
bind vy_rho_sum vy_rho_sum_check #(
    .LANES      (LANES),
    .LANE_TOWERS(LANE_TOWERS),
    .ROW_FIRST  (ROW_FIRST),
    .ROW_LAST   (ROW_LAST),
    .THRESHOLDS (THRESHOLDS),
    .SUM_W      (SUM_W)
) u_sum_check (.*);
