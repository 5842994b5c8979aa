#!/usr/bin/env bash
# Verilator build into an object folder that may already hold a build of the same testbench.
# Generated files that did not change keep their time stamps, so make recompiles only the others.
set -u
[ $# -ge 4 ] || { echo "usage: $0 <object folder> <top module> <make jobs> <verilator arguments...>" >&2; exit 2; }
obj=$1 top=$2 jobs=$3
shift 3
gen=$obj.gen
rm -rf "$gen"
mkdir -p "$obj"

# One C++ file per generated file, so that a changed module recompiles only its own files
verilator "$@" --output-groups 0 --top-module "$top" -Mdir "$gen" || exit 1

# Objects of other flags or file places are not reused. OPT_FAST from the environment
# replaces the optimization of the model's hot code.
echo "${OPT_FAST:-}" >"$gen/opt_fast.txt"
cmp -s "$gen/V$top.mk" "$obj/V$top.mk" && cmp -s "$gen/opt_fast.txt" "$obj/opt_fast.txt" || rm -rf "${obj:?}"/*
for file in "$gen"/*; do
  cmp -s "$file" "$obj/${file##*/}" || cp "$file" "$obj/"
done
rm -rf "$gen"
make -C "$obj" -f "V$top.mk" -j "$jobs" ${OPT_FAST:+"OPT_FAST=$OPT_FAST"}
