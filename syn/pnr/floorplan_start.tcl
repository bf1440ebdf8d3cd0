# Reset nets stay unbuffered until placement, so the floorplan's timing repair
# would size cells for recovery paths that later buffering shortens anyway.
# Only data pins are timed until the end of the floorplan.
set sta_recovery_removal_checks_enabled 0
