# Mutant M50 against the original itb_scale_coef, by k-induction
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top itb_mut_m50_miter itb_pkg.sv itb_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv gold.sv gate.sv m50_miter.sv
prep -top itb_mut_m50_miter

[files]
itb_pkg.sv
itb_ram_1r1w.sv
fakeregfile_32x46.sv
fakeregfile_64x64.sv
gold.sv
gate.sv
m50_miter.sv
