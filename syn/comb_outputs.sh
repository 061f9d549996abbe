#!/usr/bin/env bash
# Lists unit outputs that have a combinational path from a unit input or from RAM macro read data.
set -uo pipefail
cd "$(dirname "$0")/.."
out=${OUT:-build/comb}
mkdir -p "$out"
files=$(grep -v '^\s*$' rtl/rk_scd.f | tr '\n' ' ')
units=${*:-rk_ingress rk_defect_compressor rk_window_manager rk_decode_lane rk_pauli_frame \
  rk_weight_config rk_host_regs rk_power_ctrl}

# Cones stop at every flop type left after proc and opt, and at the macros and clock-gate cells,
# whose outputs are clocked. Small memories are mapped to flops first.
flops='$dff,$dffe,$sdff,$sdffe,$sdffce,$adff,$adffe,$aldff,$aldffe,$dffsr,$dffsre,$ff'
flops="$flops,fakeregfile_128x64,fakeram7_256x32,ICGx1_ASAP7_75t_R"
status=0
for unit in $units; do
  if ! yosys -q -l "$out/$unit.log" -p "
      read_slang -DSYNTHESIS -DRK_ASAP7_CELLS --top $unit $files syn/macros_bb.sv;
      hierarchy -check -top $unit;
      proc;
      flatten;
      memory;
      opt -fast;
      opt_clean;
      tee -q -o $out/$unit.inputs select -list i:* %co*:-$flops o:* %i;
      tee -q -o $out/$unit.rams select -list t:fake* %co1 %co*:-$flops o:* %i
    " > /dev/null 2>&1; then
    echo "$unit: FAILED (see $out/$unit.log)"
    status=1
    continue
  fi
  from_inputs=$(sed -n 's#^[^/]*/##p' "$out/$unit.inputs" | sort | tr '\n' ' ')
  from_rams=$(sed -n 's#^[^/]*/##p' "$out/$unit.rams" | sort | tr '\n' ' ')
  echo "$unit: from inputs: ${from_inputs:-none}"
  echo "$unit: from RAM data: ${from_rams:-none}"
done
exit $status
