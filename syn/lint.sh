#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build of rk_scd_top. Waivers live in syn/lint_waivers.vlt.
set -uo pipefail
out=${1:-build/lint}
mkdir -p "$out"
cd "$(dirname "$0")/.."
status=0

for defines in "" "+define+RK_ASAP7_CELLS"; do
  name=${defines:+asap7_cells}
  name=${name:-default}
  if verilator --lint-only -Wall $defines --top-module rk_scd_top syn/lint_waivers.vlt \
      -f rtl/rk_scd.f syn/macros_bb.sv > "$out/verilator_$name.log" 2>&1; then
    echo "lint: verilator $name clean"
  else
    echo "lint: verilator $name FAILED"
    grep -E "^%(Warning|Error)" "$out/verilator_$name.log" | head -40
    status=1
  fi

  slang_defines=${defines:+-DRK_ASAP7_CELLS}
  if slang --top rk_scd_top -DSYNTHESIS $slang_defines -f rtl/rk_scd.f syn/macros_bb.sv \
      > "$out/slang_$name.log" 2>&1 && ! grep -q "warning:" "$out/slang_$name.log"; then
    echo "lint: slang $name clean"
  else
    echo "lint: slang $name FAILED"
    grep -E "(error|warning):" "$out/slang_$name.log" | head -40
    status=1
  fi
done

exit $status
