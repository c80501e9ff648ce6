-F ../../../../rtl/vy_common.f
-F ../../../../rtl/link/vy_link.f
vy_aligner_tb.sv
../../../cover/vy_aligner_cover.sv
../../../cover/vy_link_lock_cover.sv
