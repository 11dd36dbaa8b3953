# ============================================================================
# time_resets.tcl : Time the asynchronous clear pins after placement
# ============================================================================

unset_path_exceptions -to [all_registers -async_pins]
