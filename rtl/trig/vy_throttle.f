vy_bucket.sv
vy_trigger_rule.sv
vy_throttle.sv
