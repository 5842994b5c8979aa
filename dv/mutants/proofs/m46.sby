# Mutant M46 against the original itb_walk_chroma, by k-induction, for the offset and fetch instances
[tasks]
offset
fetch

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
offset: read_slang -D SYNTHESIS -G FETCH=0 --top itb_mut_m46_miter itb_pkg.sv gold.sv gate.sv m46_miter.sv
fetch: read_slang -D SYNTHESIS -G FETCH=1 --top itb_mut_m46_miter itb_pkg.sv gold.sv gate.sv m46_miter.sv
prep -top itb_mut_m46_miter

[files]
itb_pkg.sv
gold.sv
gate.sv
m46_miter.sv
