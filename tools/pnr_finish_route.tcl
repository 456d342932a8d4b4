# markers that detailed routing leaves at the crowded pin edges
set markers [finish_route]
puts "finish_route left $markers markers"
