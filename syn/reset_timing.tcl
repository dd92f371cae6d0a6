# ============================================================================
# reset_timing.tcl : time recovery and removal once reset is buffered
# ============================================================================

# The constraints leave the asynchronous pins untimed before placement. The
# flow has buffered the reset net by now, so drop that exception and let the
# repair of clock tree synthesis and of later steps see recovery and removal.
unset_path_exceptions -to [all_registers -async_pins]
