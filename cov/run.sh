#!/bin/sh
# Coverage runs under Verilator

set -u

# Arguments: build folder, data folder, then jobs as unit:NAME:SEED or
# top:TEST:SEED. A failed run does not stop the others.
build_dir=$1
dat_dir=$2
shift 2

timeout_s=${COV_TIMEOUT:-600}
jobs=${COV_JOBS_CPP:-2}
flags="--binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style"

mkdir -p "$build_dir" "$dat_dir"
built=" "
broken=" "
pass=0
fail=0

for job in "$@"; do
  kind=${job%%:*}
  rest=${job#*:}
  name=${rest%%:*}
  seed=${rest#*:}

  # Pick the file list and plusargs
  case $kind in
    unit)
      list=dv/unit/$name/files.f
      dir=$build_dir/unit-$name
      args=""
      ;;
    top)
      list=dv/top/files.f
      dir=$build_dir/top
      args="+test=$name"
      ;;
    *)
      echo "coverage: bad job '$job'"
      fail=$((fail + 1))
      continue
      ;;
  esac
  dat=$dat_dir/$kind-$name-$seed.dat
  log=$dat_dir/$kind-$name-$seed.log
  rm -f "$dat" "$log"

  # Build each testbench once
  case $built in
    *" $dir "*) ;;
    *)
      built="$built$dir "
      mkdir -p "$dir"
      if [ ! -f "$list" ]; then
        echo "FAIL build $kind $name (no $list)"
        broken="$broken$dir "
      else
        echo "coverage: building $dir from $list"
        if verilator $flags -j "$jobs" -f "$list" dv/c/pal_dpi.c \
             --top-module tb --Mdir "$dir/obj" -o Vtb \
             -LDFLAGS -lz > "$dir/build.log" 2>&1; then
          :
        else
          echo "FAIL build $kind $name (see $dir/build.log)"
          grep -m 5 '%Error' "$dir/build.log"
          broken="$broken$dir "
        fi
      fi
      ;;
  esac
  case $broken in
    *" $dir "*)
      echo "FAIL $kind $name seed $seed (no build)"
      fail=$((fail + 1))
      continue
      ;;
  esac

  # Run with the coverage file named per run
  if timeout "$timeout_s" "$dir/obj/Vtb" +verilator+seed+"$seed" \
       +verilator+coverage+file+"$dat" $args > "$log" 2>&1; then
    if grep -q -E '^%(Error|Fatal)' "$log"; then
      echo "FAIL $kind $name seed $seed (errors in $log)"
      grep -m 5 -E '^%(Error|Fatal)' "$log"
      fail=$((fail + 1))
    elif [ -f "$dat" ]; then
      echo "PASS $kind $name seed $seed"
      pass=$((pass + 1))
    else
      echo "FAIL $kind $name seed $seed (no $dat)"
      fail=$((fail + 1))
    fi
  else
    status=$?
    if [ $status -eq 124 ]; then
      echo "FAIL $kind $name seed $seed (timed out after ${timeout_s}s, see $log)"
    else
      echo "FAIL $kind $name seed $seed (exit $status, see $log)"
    fi
    grep -m 5 -E '%Error|%Fatal|ERROR|FAIL' "$log"
    fail=$((fail + 1))
  fi
done

echo "coverage runs: $pass passed, $fail failed"
[ $fail -eq 0 ]
