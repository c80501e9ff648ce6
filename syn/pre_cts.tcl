# CONSTRAINTS AFTER PLACEMENT
# The reset net is buffered now. The exception that kept set and clear pins
# out of timing is taken back, and the constraints are read again with placed
# set, which also counts port delays from a register's clock. The written SDC
# of this step carries both to the later steps.
unset_path_exceptions -to [all_registers -async_pins]
set placed 1
source [file join [file dirname [info script]] vy_l1t.sdc]
