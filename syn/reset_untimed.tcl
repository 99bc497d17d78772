# Until the placer has buffered it, the synchronized reset drives every
# register from one pin, so its paths are set false up to placement.
set reset_sync [get_cells -of_objects \
  [get_pins -of_objects [get_nets rst_ni] -filter "direction==input"]]
set_false_path -from $reset_sync
