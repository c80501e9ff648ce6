-F ../../../../rtl/vy_common.f
-F ../../../../rtl/link/vy_link.f
vy_aligner_tb.sv
