# The reset port reaches every control register over one net that placement has not buffered yet,
# so its delay here is meaningless. We cut it out of timing for the floorplan's repair, which would
# otherwise size logic against it; reset_timed.tcl takes the cut back before placement.
set_false_path -from [get_ports i_rst_n]
