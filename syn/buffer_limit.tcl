# Buffer limit of the timing repairs

# Let the hold repairs add buffers up to 60% of the instances instead of the resizer's 20%.
# A unit laid out alone has its inputs on the die edge with a 0.5 ns minimum input delay
# against an ideal clock, while its flops see the propagated clock, so a unit that registers
# wide inputs directly needs a delay buffer on nearly every input bit (1,957 hold endpoints in
# the 9,408 instances of bth_dma_pack). In the assembled block those inputs come from flops on
# the same clock tree.
if {[llength [info procs bth_repair_timing_helper]] == 0} {
  rename repair_timing_helper bth_repair_timing_helper
  proc repair_timing_helper {args} {
    bth_repair_timing_helper {*}$args -max_buffer_percent 60
  }
}
