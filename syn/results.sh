#!/usr/bin/env bash
# Synthesis results table
#
# Usage: syn/results.sh BUILD_DIR UNIT...
# Prints one row per unit from its summary, cell statistics and run record
# (worst path with its logic depth, run time and RTL commit) and fails when a
# unit is missing, did not synthesize or has negative setup slack.

set -u
build_dir=$1
shift

problems=0
table=$build_dir/results.txt
{
  printf '%-20s %9s %10s %12s %7s %6s %7s %-13s %s\n' unit "slack ps" cells "area um2" macros \
    depth "time s" "rtl" "worst path"
  for unit in "$@"; do
    summary=$build_dir/$unit/summary.txt
    stat=$build_dir/$unit/stat.txt
    if [ ! -f "$summary" ]; then
      printf '%-20s %9s\n' "$unit" "not run"
      problems=$((problems + 1))
      continue
    fi
    IFS='|' read -r label slack start end depth < "$summary"
    commit=- seconds=-
    if [ -f "$build_dir/$unit/run.txt" ]; then
      IFS='|' read -r commit seconds < "$build_dir/$unit/run.txt"
    fi
    if [ "$label" != all ]; then
      printf '%-20s %9s\n' "$unit" "$label"
      problems=$((problems + 1))
      continue
    fi
    cells=$(awk '/cells$/ && !done {print $1; done=1}' "$stat")
    area=$(awk '/Chip area for (top )?module/ {print $NF}' "$stat" | tail -1)
    macros=$(awk '/fake(ram|regfile)/ {sum += $1} END {print sum + 0}' "$stat")
    printf '%-20s %9s %10s %12.0f %7s %6s %7s %-13s %s -> %s\n' "$unit" "$slack" "$cells" "$area" \
      "$macros" "${depth:--}" "$seconds" "$commit" "$start" "$end"
    if [ "$slack" -lt 0 ]; then
      problems=$((problems + 1))
    fi
  done
} > "$table"
cat "$table"

if [ "$problems" -ne 0 ]; then
  echo "synth: FAILED, $problems units missing, not synthesized or with negative slack (table in $table)"
  exit 1
fi
echo "synth: every unit meets timing (table in $table)"
