source $::env(SCRIPTS_DIR)/load.tcl

# The flow places a block's pins only after global placement. An abstract
# made at floorplan needs pin shapes, so they are placed here without the
# cells' positions, in a copy of the floorplan that nothing later in the
# flow reads.
load_design 2_floorplan.odb 2_floorplan.sdc
source_env_var_if_exists PRE_IO_PLACEMENT_TCL
place_pins -hor_layers $::env(IO_PLACER_H) -ver_layers $::env(IO_PLACER_V)
orfs_write_db $::env(RESULTS_DIR)/2_floorplan_pins.odb
