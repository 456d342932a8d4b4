# markers that detailed routing leaves at the crowded pin edges
set markers [finish_route]

# The router is called once more from the mended wires, which clears about
# half of what is left. A third call cleared only three more markers.
if {$markers > 0} {
  detailed_route {*}$::all_args
  set markers [finish_route]
}
puts "finish_route left $markers markers"
