#!/bin/sh
# Coverage figures of the RTL and the test plan's cover points

set -u

# Arguments: report folder with the runs' data in dat/, lowest line and
# branch percentage, the test plan whose cover points must be hit (none when
# empty), and the sources counted as an lcov pattern (rtl/* when empty)
dir=$1
min=$2
plan=${3:-}
sources=${4:-rtl/*}

# Merge every run
dats=$(ls "$dir"/dat/*.dat 2>/dev/null)
[ -n "$dats" ] || { echo "coverage: no data files in $dir/dat"; exit 1; }
echo "coverage: merging $(echo "$dats" | wc -l) data files"
verilator_coverage --write "$dir/merged.dat" $dats || exit 1

# Summarize the line and the branch points of the counted sources with lcov
status=0
for kind in line branch; do
  verilator_coverage --filter-type "$kind" --write-info "$dir/$kind-all.info" "$dir/merged.dat" &&
    lcov --rc branch_coverage=1 --extract "$dir/$kind-all.info" "$sources" -o "$dir/$kind.info" \
      > "$dir/$kind.log" 2>&1 &&
    lcov --rc branch_coverage=1 --summary "$dir/$kind.info" > "$dir/$kind.txt" 2>&1 ||
    { cat "$dir/$kind.log" "$dir/$kind.txt" 2>/dev/null; exit 1; }
  label=$([ "$kind" = line ] && echo lines || echo branches)
  result=$(grep "^ *$label\.*: [0-9.]*% " "$dir/$kind.txt" | sed 's/^ *//')
  figure=$(echo "$result" | sed -n 's/^[a-z.]*: \([0-9.]*\)% .*/\1/p')
  if [ -z "$figure" ]; then
    echo "coverage: no $label figure in $dir/$kind.txt"
    status=1
  elif awk -v f="$figure" -v m="$min" 'BEGIN { exit !(f < m) }'; then
    echo "coverage: $result of the $kind points, below $min%"
    status=1
  else
    echo "coverage: $result of the $kind points"
  fi
done

# Lines never run, marked in the annotated sources
verilator_coverage --annotate "$dir/annotated" --annotate-min 1 "$dir/merged.dat" \
  > "$dir/annotate.log" 2>&1 || { cat "$dir/annotate.log"; exit 1; }
[ -n "$plan" ] || exit $status

# Take the cover points of the plan's table, except rows reported only, and
# find each by its bin name in the merged data
[ -f "$plan" ] || { echo "coverage: no $plan"; exit 1; }
names=$(awk '
  /^Cover points$/ { on = 1; getline; next }
  on && /^[-=~^]+$/ { exit }
  on && /^   \* - / { if (row !~ /Reported only/) print row; row = ""; rows = 1 }
  on && rows { row = row " " $0 }
  END { if (row !~ /Reported only/) print row }' "$plan" | grep -o 'CP_[A-Z0-9_]*' | sort -u)
[ -n "$names" ] || { echo "coverage: no cover points in $plan"; exit 1; }
verilator_coverage --filter-type covergroup --write "$dir/cover.dat" "$dir/merged.dat" || exit 1
a=$(printf '\001')
b=$(printf '\002')
missed=0
for name in $names; do
  hits=$(grep -a "${a}bin${b}${name}[${a}']" "$dir/cover.dat" | awk '{ s += $NF } END { print s + 0 }')
  if [ "$hits" -eq 0 ]; then
    echo "coverage: cover point $name not hit"
    missed=$((missed + 1))
  fi
done
echo "coverage: $(echo "$names" | wc -l) cover points of $plan, $missed never hit"
[ $missed -eq 0 ] || status=1
exit $status
