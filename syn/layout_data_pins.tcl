# ============================================================================
# layout_data_pins.tcl
# Time data pins only, ahead of placement repair
# ============================================================================

# Recovery and removal checks are left out of this step because the reset
# tree is still one unbuffered net. Placement repair buffers that net.
set ::sta_recovery_removal_checks_enabled 0
