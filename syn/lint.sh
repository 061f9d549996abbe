#!/usr/bin/env bash
# Verilator -Wall and slang on each shipped build of rk_scd_top, then the register header against
# rk_regs_pkg. Waivers live in syn/lint_waivers.vlt.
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

# Register header against rk_regs_pkg. Every package constant must be in the header with the same
# value, and every register offset of the header must be one of them.
pkg_constants='.. | objects | select(.kind == "Package" and .name == "rk_regs_pkg") | .members[]
  | select(.kind == "Parameter") | "\(.name) \(.value)"'
rm -f "$out"/regs_*
if gcc -Wall -Werror -Isw/include -o "$out/regs_dump" sw/test/regs_dump.c > "$out/regs.log" 2>&1 &&
  slang -q -Wno-missing-top --ast-json "$out/regs_pkg.json" rtl/pkg/rk_pkg.sv rtl/pkg/rk_regs_pkg.sv \
    >> "$out/regs.log" 2>&1 &&
  diff <(jq -r "$pkg_constants" "$out/regs_pkg.json" | sed "s/ [0-9]*'d/ /" | sort) \
    <("$out/regs_dump" | sort) >> "$out/regs.log" &&
  diff <(gcc -dM -E sw/include/rk_scd_regs.h | grep -o 'RK_SCD_REG_[A-Z0-9_]*' | sort -u) \
    <(grep -o 'RK_SCD_REG_[A-Z0-9_]*' sw/test/regs_dump.c | sort -u) >> "$out/regs.log"; then
  echo "lint: register header matches rk_regs_pkg"
else
  echo "lint: register header FAILED"
  tail -20 "$out/regs.log"
  status=1
fi

exit $status
