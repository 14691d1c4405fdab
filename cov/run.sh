#!/bin/sh
# Coverage builds and runs under Verilator

set -u

# Steps, each called by cov/coverage.mk as one job of the make pool:
#   build DIR LIST          build the testbench of file list LIST in DIR
#   run DIR DATA RUN SEED [PLUSARGS...]
#                           run the build in DIR as run RUN (kind-name-seed)
#                           and leave RUN.dat, RUN.log and RUN.verdict in DATA
#   collect DATA REPORT RUN...
#                           link the data of the runs into REPORT/dat and
#                           count their verdicts; a run without one failed
timeout_s=${COV_TIMEOUT:-600}
step=${1:-}
[ $# -gt 0 ] && shift

# Build one testbench, with the exclusions read before the sources. The C++
# compile is left without -j so that it takes its jobs from the make pool,
# and its files are joined into two groups as -j 2 did before, because
# without -j Verilator compiles each of the many small files on its own.
# The optimized part is compiled at -O1, not Verilator's -Os: on the flit
# decoder's testbench that took a third less processor time to build and
# ran its test about as fast.
build() {
  dir=$1
  list=$2
  mkdir -p "$dir"
  rm -f "$dir/built"
  echo "coverage: building $dir from $list"
  if [ -f "$list" ] && verilator --binary --timing --assert --coverage-line --coverage-user \
       -Wno-fatal -Wno-lint -Wno-style --output-groups 2 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 \
       cov/exclusions.vlt -f "$list" dv/c/pal_dpi.c \
       --top-module tb --Mdir "$dir/obj" -o Vtb -LDFLAGS -lz > "$dir/build.log" 2>&1; then
    touch "$dir/built"
    echo "coverage: built $dir"
  else
    echo "FAIL build $dir (see $dir/build.log)"
  fi
}

# Run one job and leave a one-line verdict beside its data file
run() {
  dir=$1
  data=$2
  name=$3
  seed=$4
  shift 4
  base=$data/$name
  mkdir -p "$data"
  rm -f "$base.dat" "$base.verdict"
  label=$(echo "$name" | sed 's/-\([^-]*\)$/ seed \1/; s/-/ /')
  if [ ! -f "$dir/built" ]; then
    verdict="FAIL $label (no build)"
  elif timeout "$timeout_s" "$dir/obj/Vtb" +verilator+seed+"$seed" \
       +verilator+coverage+file+"$base.dat" "$@" > "$base.log" 2>&1; then
    if grep -q -E '^%(Error|Fatal)' "$base.log"; then
      verdict="FAIL $label (errors in $base.log)"
    elif [ -f "$base.dat" ]; then
      verdict="PASS $label"
    else
      verdict="FAIL $label (no $base.dat)"
    fi
  else
    status=$?
    verdict="FAIL $label (exit $status, see $base.log)"
    [ $status -eq 124 ] && verdict="FAIL $label (timed out after ${timeout_s}s)"
  fi
  echo "$verdict" | tee "$base.verdict"
}

# Gather the data of one report and count the verdicts
collect() {
  data=$1
  report=$2
  shift 2
  mkdir -p "$report/dat"
  fail=0
  for name in "$@"; do
    if grep -q '^PASS' "$data/$name.verdict" 2>/dev/null; then
      ln -f "$data/$name.dat" "$report/dat/$name.dat" 2>/dev/null ||
        cp "$data/$name.dat" "$report/dat/$name.dat"
    else
      fail=$((fail + 1))
      cat "$data/$name.verdict" 2>/dev/null || echo "FAIL $name (no verdict)"
    fi
  done
  echo "coverage runs: $(($# - fail)) passed, $fail failed"
  [ $fail -eq 0 ]
}

case $step in
  build) build "$@" ;;
  run) run "$@" ;;
  collect) collect "$@" ;;
  *)
    echo "usage: cov/run.sh build|run|collect ARGS"
    exit 1
    ;;
esac
