# Give the reset paths back before the floorplan's constraints are written,
# so that placement and every later step time them.
set reset_sync [get_cells -of_objects \
  [get_pins -of_objects [get_nets rst_ni] -filter "direction==input"]]
unset_path_exceptions -from $reset_sync
