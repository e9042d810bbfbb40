# timing repair after the clock tree, in place of the flow's own. a unit's
# inputs reach its flops after the 50 ps minimum input delay, but its clock
# arrives after the insertion delay of the tree, so at the BC corner every
# registered input needs hold delay. the platform's list of cells not to use
# takes in the ASAP7 hold buffers, so they are allowed for this repair, and the
# limit on inserted buffers is raised from the flow's 20% of the instances
unset_dont_use [get_lib_cells {HB1xp67_ASAP7_75t_R HB2xp67_ASAP7_75t_R HB3xp67_ASAP7_75t_R HB4xp67_ASAP7_75t_R}]
repair_timing_helper -max_buffer_percent 100

set result [catch { detailed_placement } message]
if { $result != 0 } {
  save_progress 4_1_error
  error "detailed placement failed after the repair: $message"
}
check_placement -verbose
