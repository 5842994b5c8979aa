# Gate register names on the gold side. The lane registers have no reset, so eqy must
# pair each with its gold copy for both designs to start alike. The gold CSC runs one
# stage behind its input register, so a gate register of stage n takes the name of the
# gold one of stage n - 1, and the gate's stage 1 takes the input register or, for the
# matrix, the gold choice that reads it. A gold bit that several gate registers hold (the
# stage 1 pixel, the lane copies of the matrix) is named once, as pass_r and as the
# lane 0 copy, and the stage 1 chroma fraction as uv_frac1_r (itb_unpack_csc_gate.tcl).
yosys -import
set lanes 8
set luma_w 8
set chroma_w 22
set frac_w 6

# A gate name over gold pieces, given from the least significant bit up as net and width
proc alias {name pieces} {
  set width 0
  foreach {net piece_width} $pieces {
    incr width $piece_width
  }
  yosys add -wire "\\$name" $width
  set low 0
  foreach {net piece_width} $pieces {
    set high [expr {$low + $piece_width - 1}]
    yosys connect -set "\\$name\[$high:$low\]" "\\$net"
    set low [expr {$high + 1}]
  }
}

# Stage control and pass-through pixel: the input register, then the gold stages
foreach {name width} {valid_r 1 n_r 4 eol_r 1 yuv_r 1 fmt_r 5 pass_r 256} {
  set input_name "input_$name"
  if {$name eq "pass_r"} {
    set input_name input_px_r
  }
  alias $name [list $input_name $width "u_csc.$name" [expr {5 * $width}]]
}

# Stage 1 matrix and chroma fraction
alias m1_r {u_csc.matrix_in[143:0] 144}
alias p1_r {u_csc.matrix_in[191:144] 48}
alias q1_r {u_csc.matrix_in[239:192] 48}
alias uv_frac1_r [list input_uv_frac_r [expr {$lanes * $frac_w}]]

# Delayed output offsets
alias {q_r[0]} {u_csc.q1_r 48}
for {set stage 1} {$stage < 4} {incr stage} {
  alias "q_r\[$stage\]" [list "u_csc.q_r\[[expr {$stage - 1}]\]" 48]
}

# Lanes
for {set lane 0} {$lane < $lanes} {incr lane} {
  set gate "g_lane\[$lane\].u_lane"
  set gold "u_csc.g_lane\[$lane\].u_lane"
  if {$lane == 0} {
    alias "$gate.m2_r" {u_csc.m1_r 144}
  }
  set low [expr {$lane * $luma_w}]
  alias "$gate.luma2_r" [list "u_csc.luma1_r\[[expr {$low + $luma_w - 1}]:$low\]" $luma_w]
  set low [expr {$lane * $chroma_w}]
  alias "$gate.chroma2_r" [list "u_csc.chroma1_r\[[expr {$low + $chroma_w - 1}]:$low\]" $chroma_w]
  foreach {gate_name gold_name width} {luma3_r luma2_r 51 chroma3_r chroma2_r 168 part4_r part3_r 114
                                       sum5_r sum4_r 114 o_px o_px 32 o_qoff o_qoff 12} {
    alias "$gate.$gate_name" [list "$gold.$gold_name" $width]
  }
}
