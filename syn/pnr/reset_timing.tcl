# Time the reset pins from placement on

# Placement and the repairs after it buffer the reset net, so recovery and
# removal at the reset pins are timed from here.
puts "layout: timing recovery and removal at the reset pins from placement on"
unset_path_exceptions -to [all_registers -async_pins]
