#!/bin/sh
# Coverage runs under Verilator

set -u

# Arguments: build folder, data folder, then jobs as unit:NAME:SEED or
# top:TEST:SEED. A failed run does not stop the others.
build_dir=$1
dat_dir=$2
shift 2

timeout_s=${COV_TIMEOUT:-600}
cores=${COV_CORES:-$(nproc)}
flags="--binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style"
export build_dir dat_dir timeout_s flags

mkdir -p "$build_dir" "$dat_dir"

# Name the build folder and file list of one job
job_dir() {
  case ${1%%:*} in
    unit) rest=${1#*:}; echo "$build_dir/unit-${rest%%:*}" ;;
    top) echo "$build_dir/top" ;;
    *) echo "" ;;
  esac
}

job_list() {
  case ${1%%:*} in
    unit) rest=${1#*:}; echo "dv/unit/${rest%%:*}/files.f" ;;
    top) echo "dv/top/files.f" ;;
    *) echo "" ;;
  esac
}

# Build one testbench into its folder
build_one() {
  dir=$1
  list=$2
  mkdir -p "$dir"
  rm -f "$dir/built"
  if [ ! -f "$list" ]; then
    echo "FAIL build $dir (no $list)"
    return 0
  fi
  echo "coverage: building $dir from $list"
  if verilator $flags -j 2 -f "$list" dv/c/pal_dpi.c \
       --top-module tb --Mdir "$dir/obj" -o Vtb \
       -LDFLAGS -lz > "$dir/build.log" 2>&1; then
    touch "$dir/built"
  else
    echo "FAIL build $dir (see $dir/build.log)"
    grep -m 5 '%Error' "$dir/build.log"
  fi
}

# Run one job and leave a one-line verdict beside its data file
run_one() {
  job=$1
  kind=${job%%:*}
  rest=${job#*:}
  name=${rest%%:*}
  seed=${rest#*:}
  dir=$2
  dat=$dat_dir/$kind-$name-$seed.dat
  log=$dat_dir/$kind-$name-$seed.log
  verdict=$dat_dir/$kind-$name-$seed.verdict
  args=""
  [ "$kind" = top ] && args="+test=$name"
  rm -f "$dat" "$log"
  if [ ! -f "$dir/built" ]; then
    echo "FAIL $kind $name seed $seed (no build)" | tee "$verdict"
    return 0
  fi
  if timeout "$timeout_s" "$dir/obj/Vtb" +verilator+seed+"$seed" \
       +verilator+coverage+file+"$dat" $args > "$log" 2>&1; then
    if grep -q -E '^%(Error|Fatal)' "$log"; then
      echo "FAIL $kind $name seed $seed (errors in $log)" | tee "$verdict"
    elif [ -f "$dat" ]; then
      echo "PASS $kind $name seed $seed" | tee "$verdict"
    else
      echo "FAIL $kind $name seed $seed (no $dat)" | tee "$verdict"
    fi
  else
    status=$?
    if [ $status -eq 124 ]; then
      echo "FAIL $kind $name seed $seed (timed out after ${timeout_s}s, see $log)" | tee "$verdict"
    else
      echo "FAIL $kind $name seed $seed (exit $status, see $log)" | tee "$verdict"
    fi
  fi
}

# Check the job names first
for job in "$@"; do
  if [ -z "$(job_dir "$job")" ]; then
    echo "coverage: bad job '$job'"
    exit 1
  fi
done

# Build every testbench once, several at a time, the top-level one first
# because it takes longest
builds=""
for job in top:first:0 "$@"; do
  case $job in
    top:first:0) case " $* " in *" top:"*) ;; *) continue ;; esac ;;
  esac
  pair="$(job_dir "$job")|$(job_list "$job")"
  case " $builds " in
    *" $pair "*) ;;
    *) builds="$builds $pair" ;;
  esac
done
running=0
for pair in $builds; do
  build_one "${pair%%|*}" "${pair#*|}" &
  running=$((running + 1))
  if [ $running -ge $(( (cores + 1) / 2 )) ]; then
    wait
    running=0
  fi
done
wait

# Run every job, several at a time
rm -f "$dat_dir"/*.verdict
running=0
for job in "$@"; do
  run_one "$job" "$(job_dir "$job")" &
  running=$((running + 1))
  if [ $running -ge "$cores" ]; then
    wait
    running=0
  fi
done
wait

# Count the verdicts; a job without one failed
pass=0
fail=0
for job in "$@"; do
  rest=${job#*:}
  name=${rest%%:*}
  verdict=$dat_dir/${job%%:*}-$name-${rest#*:}.verdict
  if [ -f "$verdict" ] && grep -q '^PASS' "$verdict"; then
    pass=$((pass + 1))
  else
    fail=$((fail + 1))
  fi
done

echo "coverage runs: $pass passed, $fail failed"
[ $fail -eq 0 ]
