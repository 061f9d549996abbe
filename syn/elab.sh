#!/usr/bin/env bash
# Yosys elaboration of the whole design: no latch, combinational loop, undriven or multiply driven net.
set -euo pipefail
out=${1:-build/elab}
mkdir -p "$out"
cd "$(dirname "$0")/.."
files=$(grep -v '^\s*$' rtl/rk_scd.f | tr '\n' ' ')

# The ASAP7 clock-gate cell view is used, so any latch left is unintended.
if yosys -q -l "$out/elab.log" -p "
    read_slang -DSYNTHESIS -DRK_ASAP7_CELLS --top rk_scd_top $files syn/macros_bb.sv;
    hierarchy -check -top rk_scd_top;
    proc;
    opt_clean;
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_*;
    check -assert -noinit;
    stat -top rk_scd_top
  " > /dev/null 2>&1; then
  echo "elab: clean"
else
  echo "elab: FAILED (see $out/elab.log)"
  grep -iE "error|warning|assert" "$out/elab.log" | head -40
  exit 1
fi
