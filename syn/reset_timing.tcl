# RESET TIMING
# Placement has buffered the reset net by now, so recovery and removal at
# the asynchronous reset pins are timed and repaired from here on.
unset_path_exceptions -to [all_registers -async_pins]
