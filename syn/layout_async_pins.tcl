# Placement has buffered the synchronized reset by now. The exception on the asynchronous pins is
# taken back here, and every later step reads the constraints that this one writes, so the clock
# tree's repair, the router and sign-off all time recovery and removal.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}
puts "Timing recovery and removal at [llength $async_pins] asynchronous pins"
