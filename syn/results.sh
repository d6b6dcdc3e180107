#!/usr/bin/env bash
# Synthesis results table
#
# Usage: syn/results.sh BUILD_DIR UNIT...
# Prints one row per unit from its summary, cell statistics and run record
# (worst path with its logic depth, run time and RTL commit) and fails when a
# unit is missing, did not synthesize, cannot be read or has negative setup
# slack. A build from timing models counts the cells of its units and lists its
# path groups.

set -u
build_dir=$1
shift

stat_cells() {
  awk '/cells$/ && !done {print $1; done=1}' "$1"
}

stat_macros() {
  awk '/fake(ram|regfile)/ {sum += $1} END {print sum + 0}' "$1"
}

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
    cells=$(stat_cells "$stat" 2>/dev/null)
    area=$(awk '/Chip area for (top )?module/ {print $NF}' "$stat" 2>/dev/null | tail -1)
    macros=$(stat_macros "$stat" 2>/dev/null)

    # A unit with no timed path or no cell statistics has no result
    if [[ ! $slack =~ ^-?[0-9]+$ ]] || [[ ! $cells =~ ^[0-9]+$ ]] || [[ ! $area =~ ^[0-9.]+$ ]]; then
      printf '%-20s %9s\n' "$unit" "unreadable"
      problems=$((problems + 1))
      continue
    fi

    # Count the cells and macros of units read as timing models
    while read -r count model; do
      model_stat=$build_dir/$model/stat.txt
      if [ "$model" != "$unit" ] && [ -f "$model_stat" ]; then
        cells=$((cells - count + count * $(stat_cells "$model_stat")))
        macros=$((macros + count * $(stat_macros "$model_stat")))
      fi
    done < <(awk '$1 ~ /^[0-9]+$/ && $NF ~ /^emb_/ {print $1, $NF}' "$stat")

    printf '%-20s %9s %10s %12.0f %7s %6s %7s %-13s %s -> %s\n' "$unit" "$slack" "$cells" "$area" \
      "$macros" "${depth:--}" "$seconds" "$commit" "$start" "$end"

    # Give each path group of a build from models, and the worst path inside its units
    if grep -q '^inside|' "$summary"; then
      while IFS='|' read -r group group_slack group_start group_end group_depth; do
        case $group in
          reg2reg | in2reg | reg2out | in2out | inside)
            printf '  %-18s %9s %s -> %s, depth %s\n' "$group" "$group_slack" "$group_start" \
              "$group_end" "${group_depth:--}"
            ;;
        esac
      done < "$summary"
    fi
    if [ "$slack" -lt 0 ]; then
      problems=$((problems + 1))
    fi
  done
} > "$table"
cat "$table"

if [ "$problems" -ne 0 ]; then
  echo "synth: FAILED, $problems units missing, not synthesized, unreadable or with negative slack (table in $table)"
  exit 1
fi
echo "synth: every unit meets timing (table in $table)"
