# ============================================================================
# layout_all_pins.tcl
# Time recovery and removal again for later steps
# ============================================================================

# The floorplan's constraints, written after this hook, carry the setting
# into every later step, so it is restored before they are written
set ::sta_recovery_removal_checks_enabled 1
