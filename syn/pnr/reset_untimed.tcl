# =============================================================================
# reset_untimed.tcl : recovery and removal off before the clock tree
# =============================================================================

# The synchronized reset is one unbuffered net until placement repair, and its
# arrival is meaningless before the clock tree exists. The stages up to
# detailed placement therefore time data pins only. From clock-tree synthesis
# on the flow times recovery and removal again, so the buffered reset tree is
# repaired and signed off like any other path.
set ::sta_recovery_removal_checks_enabled 0
