#!/usr/bin/env bash
# Applies each mutant of the enabled units to a copy of the tree and runs its test there.
# A mutant is killed when its test fails (an assertion, a mismatch or the cycle watchdog). A build
# error or a wall-clock time-out is no kill. Survivors fail the run unless waived in waivers.txt (at
# most two, with reasons).
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
enabled=$root/dv/mutants/enabled_units.txt
waivers=$root/dv/mutants/waivers.txt
out=${1:-$root/build/mutants}

# One mutant per core. A build takes a second core only while it compiles C++, and the test runs
# on one.
jobs=${MUTANT_JOBS:-$(nproc)}

# Mutants of the slowest tests start first, so that none of them is left running alone at the end
first_tests="tb_decode_lane tb_predecoder tb_window_manager"
mkdir -p "$out"
: > "$out/results.tsv"

# A mutant changes one or two of the C++ files of its test, so the builds share a compiler cache
# and Verilator writes one object per file. The cache is filled by one unmutated build of every
# test in the table before the first mutant starts.
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$out/ccache CCACHE_BASEDIR=$out OUTPUT_GROUPS=0
fi

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$root/rtl" "$root/dv" "$root/syn" "$root/formal" "$root/Makefile" "$1/"
}

build_base() {
  (cd "$out/base" && make --no-print-directory BUILD=build JOBS=2 "$1" > "$1.log" 2>&1) \
    || echo "mutants: $1 failed unmutated (see $out/base/$1.log)"
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local work=$out/m$id
  copy_tree "$work"
  local current
  current=$(sed -n "${line}p" "$work/$file" | sed 's/^\s*//')
  # A line that moved is found again by its text, when that text is unique in the file.
  if [ "$current" != "$old" ]; then
    local found
    found=$(OLD_TEXT="$old" perl -ne 's/^\s+//; s/\s+$//; print "$.\n" if $_ eq $ENV{OLD_TEXT}' "$work/$file")
    if [ "$(printf '%s' "$found" | grep -c .)" -ne 1 ]; then
      printf '%s\tLINE_CHANGED\n' "$id" >> "$out/results.tsv"
      return
    fi
    line=$found
  fi
  local indent
  indent=$(sed -n "${line}p" "$work/$file" | sed 's/\S.*//')
  NEW_LINE="$indent$new" LINE_NO=$line perl -i -pe 'if ($. == $ENV{LINE_NO}) { $_ = "$ENV{NEW_LINE}\n" }' "$work/$file"
  local target="run-$test"
  case $test in top-*) target=$test ;; esac
  # Only a failing test run is a kill. A build error or a broken run of make is reported as such.
  local name=${test#top-} result start=$SECONDS
  if (cd "$work" && make --no-print-directory BUILD=build JOBS=2 "$target" > make.log 2>&1); then
    result=SURVIVED
  elif grep -q "BUILD FAILED" "$work/make.log"; then
    result=BUILD_ERROR
  elif grep -q "^$name: TIME-OUT" "$work/make.log"; then
    result=TIMEOUT
  elif grep -q "^$name: FAIL" "$work/make.log"; then
    result=KILLED
  else
    result=RUN_ERROR
  fi
  printf '%s\t%s\t%s\n' "$id" "$result" "$((SECONDS - start))" >> "$out/results.tsv"

  # Objects and the simulator go, the logs stay
  find "$work/build" -type f ! -name '*.log' -delete 2> /dev/null || true
}
export -f run_one copy_tree build_base
export out root

# ENABLED ROWS
tail -n +2 "$table" | awk -F'\t' -v first="$first_tests" '
  BEGIN { n = split(first, names, " "); for (k = 1; k <= n; k++) rank[names[k]] = k }
  { print (($8 in rank) ? rank[$8] : n + 1) "\t" $0 }' | sort -s -t$'\t' -k1,1n | cut -f2- |
while IFS=$'\t' read -r id file line class operator old new test; do
  unit=$(basename "$(dirname "$file")")
  grep -qx "$unit" "$enabled" 2> /dev/null || continue
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$file" "$line" "$old" "$new" "$test"
done > "$out/rows.tsv"

# UNMUTATED BUILDS
if [ -n "${OBJCACHE:-}" ]; then
  start=$SECONDS
  copy_tree "$out/base"
  awk -F'\t' '{ t = ($6 ~ /^top-/) ? "build-tb_top" : "build-" $6 } !seen[t]++ { print t }' \
    "$out/rows.tsv" | xargs -r -P "$jobs" -I {} bash -c 'build_base "$@"' _ {}
  find "$out/base/build" -type f ! -name '*.log' -delete 2> /dev/null || true
  echo "mutants: unmutated builds took $((SECONDS - start)) s"
fi

# MUTANTS
tr '\t\n' '\0\0' < "$out/rows.tsv" | xargs -0 -r -n 6 -P "$jobs" bash -c 'run_one "$@"' _

status=0
survivors=0
while IFS=$'\t' read -r id result seconds; do
  echo "mutant $id: $result${seconds:+ in $seconds s}"
  case $result in
    KILLED) ;;
    SURVIVED)
      if grep -q "^$id\b" "$waivers" 2> /dev/null; then echo "  waived: $(grep "^$id\b" "$waivers")"; else status=1; survivors=$((survivors + 1)); fi ;;
    *) status=1 ;;
  esac
done < <(sort -n "$out/results.tsv")
count=$(wc -l < "$out/results.tsv")
[ "$count" -gt 0 ] || { echo "mutants: no mutant ran"; exit 1; }
echo "mutants: $count run, $survivors unwaived survivors"
exit $status
