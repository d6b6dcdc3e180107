#!/usr/bin/env bash
# Layout results table
#
# Usage: syn/pnr/results.sh PNR_DIR UNIT...
# The units named are those of this run, and only they can fail it. The table
# also keeps the rows of units laid out in earlier runs.

set -u
pnr_dir=$1
shift

# Core size the units are laid out for. A unit built for fewer ports is marked.
layout_ports=8

problems=0
table=$pnr_dir/results.txt

# Print one figure, or note a problem when it is missing or not a number
figure() {
  local unit=$1 what=$2 value=$3
  if [[ ! $value =~ ^-?[0-9]+(\.[0-9]+)?([eE][-+]?[0-9]+)?$ ]]; then
    echo "pnr: $unit: cannot read $what" >&2
    return 1
  fi
  printf '%s' "$value"
}

# Print the port count, marked when reduced, and the RTL commit of a unit's
# run. A layout made before make pnr recorded them shows both as unknown,
# because its configuration may have changed since.
run_columns() {
  local unit=$1 commit=unknown ports=unknown
  if [ -f "$pnr_dir/$unit/run.txt" ]; then
    IFS='|' read -r commit ports < "$pnr_dir/$unit/run.txt"
  fi
  ports=${ports:--}
  if [[ $ports =~ ^[0-9]+$ ]] && [ "$ports" -lt "$layout_ports" ]; then
    ports="$ports reduced"
  fi
  printf '%-18s %-10s %-13s' "$unit" "$ports" "$commit"
}

# Write one row per unit to the unit's folder and count the units of this run
# that fail
for unit in "$@"; do
  mkdir -p "$pnr_dir/$unit"
  (
    run_columns "$unit"
    reports=$pnr_dir/$unit/reports/asap7/$unit/base
    logs=$pnr_dir/$unit/logs/asap7/$unit/base
    corners=$reports/6_corners.rpt
    finish=$reports/6_finish.rpt
    drc=$reports/5_route_drc.rpt
    report_log=$logs/6_report.log
    if [ -f "$pnr_dir/$unit/too_large" ]; then
      printf ' not laid out, %s cells\n' "$(cat "$pnr_dir/$unit/too_large")"
      exit 1
    fi
    missing=0
    for file in "$corners" "$finish" "$drc" "$report_log"; do
      if [ ! -f "$file" ]; then
        echo "pnr: $unit: $file is missing" >&2
        missing=1
      fi
    done
    if [ "$missing" -ne 0 ]; then
      printf ' not run\n'
      exit 1
    fi

    # Slack per corner, utilization, cells without fill and tap cells, router
    # violations and power at the slow corner
    row_ok=1
    setup=$(figure "$unit" "setup WNS" "$(awk '$1 == "setup_wns" && $2 == "WC" {print $3}' "$corners")") || row_ok=0
    tns=$(figure "$unit" "setup TNS" "$(awk '$1 == "setup_tns" && $2 == "WC" {print $3}' "$corners")") || row_ok=0
    hold=$(figure "$unit" "hold WNS" "$(awk '$1 == "hold_wns" && $2 == "BC" {print $3}' "$corners")") || row_ok=0
    setup_fast=$(figure "$unit" "fast corner setup WNS" \
      "$(awk '$1 == "setup_wns" && $2 == "BC" {print $3}' "$corners")") || row_ok=0
    hold_slow=$(figure "$unit" "slow corner hold WNS" \
      "$(awk '$1 == "hold_wns" && $2 == "WC" {print $3}' "$corners")") || row_ok=0
    util=$(figure "$unit" "utilization" \
      "$(sed -nE 's/^Design area .* ([0-9.]+)% utilization\.$/\1/p' "$report_log" | tail -1)") || row_ok=0
    cells=$(figure "$unit" "cell count" "$(awk '/^Cell type report/ {n = 0; seen = 1}
      seen && /^  (Fill|Tap) cell/ {n -= $3}
      seen && $1 == "Total" {n += $2; total = n} END {print total}' "$report_log")") || row_ok=0
    macros=$(figure "$unit" "macro count" "$(awk '$1 == "Macro" {n = $2} END {print n + 0}' "$report_log")") || row_ok=0
    violations=$(figure "$unit" "DRC count" "$(grep -c '^ *violation type' "$drc")") || row_ok=0
    power=$(figure "$unit" "power" \
      "$(awk '/report_power/ {power = 1} power && /^Corner: WC/ {wc = 1}
        wc && $1 == "Total" {print $5; exit}' "$finish")") || row_ok=0
    if [ "$row_ok" -eq 0 ]; then
      printf ' unreadable\n'
      exit 1
    fi
    printf ' %9.1f %11.1f %9.1f %9.1f %9.1f %6.1f %8s %7s %5s %10.3e\n' "$setup" "$tns" "$hold" \
      "$setup_fast" "$hold_slow" "$util" "$cells" "$macros" "$violations" "$power"
    if awk -v s="$setup" -v h="$hold" -v sf="$setup_fast" -v hs="$hold_slow" \
      'BEGIN {exit !(s < 0 || h < 0 || sf < 0 || hs < 0)}' || [ "$violations" -ne 0 ]; then
      exit 1
    fi
  ) > "$pnr_dir/$unit/row.txt" || problems=$((problems + 1))
done

# Give the units of this run first, then those of earlier runs by name
{
  printf '%-18s %-10s %-13s %9s %11s %9s %9s %9s %6s %8s %7s %5s %10s\n' unit ports rtl "setup ps" \
    "setup tns" "hold ps" "setup ff" "hold ss" "util %" cells macros drc "power W"
  for unit in "$@"; do
    cat "$pnr_dir/$unit/row.txt"
  done
  earlier=()
  for row in "$pnr_dir"/*/row.txt; do
    unit=$(basename "$(dirname "$row")")
    if [ -f "$row" ] && [[ " $* " != *" $unit "* ]]; then
      cat "$row"
      earlier+=("$unit")
    fi
  done
  if [ "${#earlier[@]}" -gt 0 ]; then
    echo "Rows from earlier runs: ${earlier[*]}"
  fi
} > "$table"
cat "$table"

if [ "$problems" -ne 0 ]; then
  echo "pnr: FAILED, $problems of $# units not laid out, unreadable, missing timing or with DRC errors (table in $table)"
  exit 1
fi
echo "pnr: $# units meet timing after routing with no DRC errors (table in $table)"
