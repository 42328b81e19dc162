# Hold repair past the buffer cap

# Repair hold again, without the cap of 20 percent on new buffers, where the
# repair after the clock tree left misses. A unit laid out alone takes its
# inputs at the minimum input delay into registers and macro pins that the
# clock reaches hundreds of picoseconds later, and wide input buses need more
# hold buffers than the cap allows. Units without misses are left as they are.
if {[worst_slack -min] < 0} {
  puts "hold_repair: worst hold slack [format %.1f [worst_slack -min]] after the clock tree repair"
  repair_timing -hold -max_buffer_percent 100 -verbose
  detailed_placement
  check_placement -verbose
  puts "hold_repair: worst hold slack [format %.1f [worst_slack -min]] after the second repair"
} else {
  puts "hold_repair: hold met after the clock tree repair"
}
