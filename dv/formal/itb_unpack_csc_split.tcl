# The lane registers have no reset, so eqy must pair each with its gold copy for both
# designs to start alike. The halves of 0c0e642 hold four lanes per register, so we
# give each lane's slice the name of its register in the split design.
yosys -import
set lanes 8
set half_lanes 4
foreach {half_name lane_name width} {luma2_r luma2_r 75 chroma2_r chroma2_r 168 part3_r part3_r 114 o_sum sum4_r 114} {
  for {set lane 0} {$lane < $lanes} {incr lane} {
    set half [expr {$lane / $half_lanes}]
    set low [expr {($lane % $half_lanes) * $width}]
    set high [expr {$low + $width - 1}]
    set alias "\\g_lane\[$lane\].u_lane.$lane_name"
    yosys add -wire $alias $width
    yosys connect -set $alias "\\g_half\[$half\].u_lanes.$half_name\[$high:$low\]"
  }
}
