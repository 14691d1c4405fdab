#!/bin/sh
# Coverage runs under Verilator

set -u

# Arguments: build folder, data folder, then jobs as KIND:NAME:SEED, where
# KIND is unit or top for the bridge and flunit or fltop for the flit link.
# A failed run does not stop the others.
build_dir=$1
dat_dir=$2
shift 2
timeout_s=${COV_TIMEOUT:-600}
cores=${COV_CORES:-$(nproc)}
mkdir -p "$build_dir" "$dat_dir"

# Name the testbench of a job as its build folder and file list
bench() {
  rest=${1#*:}
  case $1 in
    unit:*) echo "unit-${rest%%:*} dv/unit/${rest%%:*}/files.f" ;;
    top:*) echo "top dv/top/files.f" ;;
    flunit:*) echo "flunit-${rest%%:*} dv/flink/unit/${rest%%:*}/files.f" ;;
    fltop:*) echo "fltop dv/flink/top/files.f" ;;
  esac
}

# Build one testbench, with the exclusions read before the sources
build_one() {
  dir=$build_dir/$1
  mkdir -p "$dir"
  rm -f "$dir/built"
  echo "coverage: building $dir from $2"
  if [ -f "$2" ] && verilator --binary --timing --assert --coverage-line --coverage-user \
       -Wno-fatal -Wno-lint -Wno-style -j 2 cov/exclusions.vlt -f "$2" dv/c/pal_dpi.c \
       --top-module tb --Mdir "$dir/obj" -o Vtb -LDFLAGS -lz > "$dir/build.log" 2>&1; then
    touch "$dir/built"
  else
    echo "FAIL build $dir (see $dir/build.log)"
  fi
}

# Run one job and leave a one-line verdict beside its data file
run_one() {
  kind=${1%%:*}
  rest=${1#*:}
  name=${rest%%:*}
  seed=${rest#*:}
  base=$dat_dir/$kind-$name-$seed
  rm -f "$base.dat" "$base.verdict"
  args=""
  case $kind in top | fltop) args="+test=$name" ;; esac
  if [ ! -f "$build_dir/$2/built" ]; then
    verdict="FAIL $kind $name seed $seed (no build)"
  elif timeout "$timeout_s" "$build_dir/$2/obj/Vtb" +verilator+seed+"$seed" \
       +verilator+coverage+file+"$base.dat" $args > "$base.log" 2>&1; then
    if grep -q -E '^%(Error|Fatal)' "$base.log"; then
      verdict="FAIL $kind $name seed $seed (errors in $base.log)"
    elif [ -f "$base.dat" ]; then
      verdict="PASS $kind $name seed $seed"
    else
      verdict="FAIL $kind $name seed $seed (no $base.dat)"
    fi
  else
    status=$?
    verdict="FAIL $kind $name seed $seed (exit $status, see $base.log)"
    [ $status -eq 124 ] && verdict="FAIL $kind $name seed $seed (timed out after ${timeout_s}s)"
  fi
  echo "$verdict" | tee "$base.verdict"
}

# Check the job names
for job in "$@"; do
  [ -n "$(bench "$job")" ] || { echo "coverage: bad job '$job'"; exit 1; }
done

# Build each testbench once, the top-level ones first because they take longest
benches=$(for job in "$@"; do bench "$job" | tr ' ' '|'; done | sort -u)
running=0
for pair in $(echo "$benches" | grep -E '^(fl)?top'; echo "$benches" | grep -v -E '^(fl)?top'); do
  build_one "${pair%%|*}" "${pair#*|}" &
  running=$((running + 1))
  if [ $running -ge $(( (cores + 1) / 2 )) ]; then
    wait
    running=0
  fi
done
wait

# Run every job, several at a time
running=0
for job in "$@"; do
  run_one "$job" "$(bench "$job" | cut -d' ' -f1)" &
  running=$((running + 1))
  if [ $running -ge "$cores" ]; then
    wait
    running=0
  fi
done
wait

# Count the verdicts; a job without one failed
fail=0
for job in "$@"; do
  rest=${job#*:}
  grep -q '^PASS' "$dat_dir/${job%%:*}-${rest%%:*}-${rest#*:}.verdict" 2>/dev/null || fail=$((fail + 1))
done
echo "coverage runs: $(($# - fail)) passed, $fail failed"
[ $fail -eq 0 ]
