# Gate names for eqy. The flops that hold the same gold bit are merged before this, so each
# bit of the stage 1 pixel and of the matrix copies keeps one public name: pass_r for the
# pixel, lane 0 for the matrix, and uv_frac1_r for the chroma fraction, which only
# chroma1_r holds. eqy would take every further name as a cut point of its own.
yosys -import
set lanes 8
set chroma_w 22
set frac_w 6
set comp_w 11
set half_frac_w 3

yosys add -wire "\\uv_frac1_r" [expr {$lanes * $frac_w}]
for {set lane 0} {$lane < $lanes} {incr lane} {
  for {set comp 0} {$comp < 2} {incr comp} {
    set low [expr {$lane * $frac_w + $comp * $half_frac_w}]
    set from [expr {$lane * $chroma_w + $comp * $comp_w}]
    yosys connect -set "\\uv_frac1_r\[[expr {$low + 2}]:$low\]" \
        "\\chroma1_r\[[expr {$from + 2}]:$from\]"
  }
}
yosys rename -hide w:luma1_r w:chroma1_r w:*.m2_r w:g_lane?0?.u_lane.m2_r %d
