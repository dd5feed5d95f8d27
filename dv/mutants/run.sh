#!/usr/bin/env bash
# Applies each planted fault of dv/mutants/mutants.tsv to a copy of the
# repository and runs its catching test there. These are deliberate test
# bugs; the product source is never changed. Usage: run.sh [UNIT...]
set -uo pipefail
table=dv/mutants/mutants.tsv
work=${BUILD:-build}/mutants
jobs=${JOBS:-4}
mkdir -p "$work"
units=" $* "

# A copy with its build takes up to half a gigabyte, so each is deleted once
# judged, keeping its logs in logs/; the compiler cache is shared
run_one() {
  judge_one "$@"
  dir=$WORK/$1
  mkdir -p "$WORK/logs"
  for log in build.txt run.log equiv.log; do
    [ -f "$dir/$log" ] && mv "$dir/$log" "$WORK/logs/$1.$log"
  done
  [ -f "$dir/build/formal/${6#formal:}/logfile.txt" ] && [ "${6%%:*}" = formal ] &&
    mv "$dir/build/formal/${6#formal:}/logfile.txt" "$WORK/logs/$1.formal.txt"
  rm -rf "$dir"
}

judge_one() {
  id=$1; file=$2; line=$3; old=$4; new=$5; test=$6
  dir=$WORK/$id
  rm -rf "$dir"; mkdir -p "$dir"
  cp -r rtl dv sw syn Makefile "$dir"/
  python3 - "$dir/$file" "$line" "$old" "$new" <<'PY' || { echo "$id nobuild line-gone"; return; }
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
# The recorded line number may have moved; take the matching line nearest to it
matches = [i for i, text in enumerate(lines) if text.strip() == old]
if not matches:
    sys.exit(1)
index = min(matches, key=lambda i: abs(i - (line - 1)))
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
open(path, 'w').write('\n'.join(lines))
PY
  # A proof kills a fault only by failing; a proof that runs out of time
  # decides nothing, so the fault counts as a survivor
  if [ "${test%%:*}" = formal ]; then
    job=${test#formal:}
    (cd "$dir/dv/formal" && TMPDIR=/tmp timeout 1800 sby -f -d ../../build/formal/$job $job.sby > /dev/null 2>&1)
    if grep -q 'DONE (FAIL' "$dir/build/formal/$job/logfile.txt" 2>/dev/null; then
      echo "$id killed"
    else
      echo "$id survived"
    fi
    return
  fi

  # A fault that no test can catch is shown equivalent with Yosys's
  # equivalence passes on the module it changes; a fault not proved
  # equivalent counts as a survivor
  if [ "${test%%:*}" = equiv ]; then
    module=${test#equiv:}
    read_gold="read_slang -D SYNTHESIS --top $module rtl/pkg/bj_pkg.sv $file -I rtl/common"
    read_gate="read_slang -D SYNTHESIS --top $module rtl/pkg/bj_pkg.sv $dir/$file -I rtl/common"
    script="$read_gold; prep -top $module; async2sync; rename $module gold; design -stash gold;
      $read_gate; prep -top $module; async2sync; rename $module gate; design -stash gate;
      design -copy-from gold -as gold gold; design -copy-from gate -as gate gate;
      equiv_make gold gate equiv; hierarchy -top equiv; equiv_simple -seq 2; equiv_induct;
      equiv_status -assert"
    if TMPDIR=/tmp timeout 900 yosys -q -p "$script" > "$dir/equiv.log" 2>&1; then
      echo "$id equivalent"
    else
      echo "$id survived"
    fi
    return
  fi

  plusargs=
  if [[ "$test" == *+* ]]; then
    plusargs=+${test#*+}
    test=${test%%+*}
  fi
  tb=${test%%:*}
  bin=build/unit/$tb/V$tb
  args="+verilator+rand+reset+2 +verilator+seed+1 $plusargs"
  if [ "$tb" != "$test" ]; then
    bin=build/top/Vtb_top
    args="$args +TEST=${test#*:} +SEED=1"
    tb=tb_top
  fi
  # Unoptimized C++ builds in about 40 % less processor time than the suite's
  # -O1 and runs a unit testbench about twice as slow, which is the quicker
  # choice for a build that runs one seed; the gate engine's benches run for
  # minutes, so they keep -O1
  opt=-O0
  [[ " $SLOW_TBS " == *" $tb "* ]] && opt=-O1
  if ! make -s -C "$dir" BUILD=build JOBS=2 SIM_OPT=$opt "$bin" > "$dir/build.txt" 2>&1; then
    echo "$id nobuild"
    return
  fi
  # Only a failed check, an assertion or the testbench's own cycle watchdog
  # kills a fault; running out of wall-clock time decides nothing
  (cd "$dir" && timeout 1800 "$bin" $args > run.log 2>&1)
  status=$?
  if [ $status = 124 ]; then
    echo "$id timeout"
  elif [ $status = 0 ] && grep -q '^PASS' "$dir/run.log"; then
    echo "$id survived"
  else
    echo "$id killed"
  fi
}
export -f run_one judge_one
export WORK=$work
# Most of a copy's generated C++ is the same as the first copy's of the same
# bench, so a compiler cache saves about half of every later build
if command -v ccache > /dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$(cd "$work" && pwd)/ccache CCACHE_BASEDIR=$(cd "$work" && pwd) CCACHE_NOHASHDIR=1
fi
# Benches that run for minutes: their rows start first, so that the last rows
# to finish are short ones. Then one row of every other bench, which fills the
# compiler cache for the rest
export SLOW_TBS="tb_time_gate tb_gate_dense"

tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind old new test; do
  [ "$units" = "  " ] || [[ "$units" == *" $unit "* ]] || continue
  slow=2
  [[ " $SLOW_TBS " == *" ${test%%:*} "* ]] && slow=0
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$slow" "$id" "$file" "$line" "$old" "$new" "$test"
done | awk -F'\t' -v OFS='\t' '$1 == 2 && !seen[$7]++ { $1 = 1 } { print }' |
  sort -s -t$'\t' -k1,1 | while IFS=$'\t' read -r slow id file line old new test; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | sort > "$work/results.txt"

cat "$work/results.txt"
killed=$(grep -c ' killed' "$work/results.txt" || true)
survived=$(grep -c ' survived' "$work/results.txt" || true)
nobuild=$(grep -c ' nobuild' "$work/results.txt" || true)
equivalent=$(grep -c ' equivalent' "$work/results.txt" || true)
timeout=$(grep -c ' timeout' "$work/results.txt" || true)
waived=$(grep -c . dv/mutants/waivers.txt 2>/dev/null || true)
rows=$(grep -c . "$work/results.txt" || true)
echo "mutants: $rows rows, $killed killed, $equivalent proved equivalent, $survived survived ($waived waived), $nobuild did not build, $timeout out of time"
unwaived=$(grep ' survived' "$work/results.txt" | cut -d' ' -f1 | while read -r id; do
  grep -q "^$id " dv/mutants/waivers.txt 2>/dev/null || echo "$id"; done)
[ -z "$unwaived" ] || { echo "mutants: unwaived survivors: $unwaived"; exit 1; }
[ "${nobuild:-0}" = 0 ] || { echo "mutants: rows that do not build must leave the table"; exit 1; }
[ "${timeout:-0}" = 0 ] || { echo "mutants: $timeout rows ran out of time, which decides nothing"; exit 1; }
