# itb_unpack_csc against the CSC of 6392423 behind one input stage (make equiv-csc)
#
# Every register of either CSC loads only under i_en, so a stall holds both pipelines in
# step and we compare them with i_en high. The rounding constant less M * P is cut into a
# shared input on both sides, because SAT did not decide the product in halves of P
# against the 16 x 16 product within 15 minutes. The unit bench checks that part with
# random custom matrices. eqy pairs flops cell by cell, so the stage control, the stage 1
# pixel and the matrix copies are split into bits on both sides, and bits that hold the
# same value are merged on both sides alike.

[gold]
read_slang -D SYNTHESIS --top itb_unpack_csc_delay gold/itb_pkg.sv gold/itb_unpack_csc.sv gold/itb_unpack_csc_lane.sv gold/itb_unpack_csc_delay.sv
prep -flatten -top itb_unpack_csc_delay
memory_map
opt_expr
tcl itb_unpack_csc_gold.tcl
connect -set i_en 1'1
expose -input w:u_csc.bias3_r
cd itb_unpack_csc_delay
rename u_csc.bias3_r bias_cut
cd ..
opt_dff
simplemap w:input_* w:u_csc.valid_r w:u_csc.n_r w:u_csc.eol_r w:u_csc.yuv_r w:u_csc.fmt_r w:u_csc.pass_r w:u_csc.luma1_r w:u_csc.chroma1_r w:u_csc.m1_r %% %ci1:+[Q] t:$*dff* %i
opt_merge -share_all
rename itb_unpack_csc_delay itb_unpack_csc
opt_clean

[gate]
read_slang -D SYNTHESIS --top itb_unpack_csc gate/itb_pkg.sv gate/itb_unpack_csc.sv gate/itb_unpack_csc_lane.sv
prep -flatten -top itb_unpack_csc
memory_map
opt_expr
connect -set i_en 1'1
expose -input w:bias4_r
cd itb_unpack_csc
rename bias4_r bias_cut
cd ..
opt_dff
simplemap w:valid_r w:n_r w:eol_r w:yuv_r w:fmt_r w:pass_r w:luma1_r w:chroma1_r w:*.m2_r w:*.luma2_r w:*.chroma2_r %% %ci1:+[Q] t:$*dff* %i
opt_merge -share_all
opt_clean
tcl itb_unpack_csc_gate.tcl
opt_clean

[collect *]
join valid_r
join n_r
join eol_r
join yuv_r
join fmt_r
join pass_r
join uv_frac1_r

[strategy sby]
use sby
depth 8
engine smtbmc bitwuzla
