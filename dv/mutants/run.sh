#!/usr/bin/env bash
# Apply each planted fault of the table to a copy of the tree and run its test
# Usage: run.sh TABLE OUTPUT_DIR JOBS [ID...]
# MUTANT_SELECT=sim takes the rows run by a simulation test, formal the rows run by a
# proof (test formal-*); unset, every row.
# The unchanged tree's tests run in place with BUILD set to MUTANT_BASE_BUILD (default
# build), so that binaries already built there are reused.
set -u
table=$(realpath "$1")
out=$(realpath -m "$2")
jobs=$3
shift 3
root=$(realpath "$(dirname "$0")/../..")
base_build=$(realpath -m "${MUTANT_BASE_BUILD:-$root/build}")
timeout_s=${MUTANT_TIMEOUT:-1800}
rm -rf "$out/source" "$out/results.txt"
mkdir -p "$out/source"

# Every run starts from one snapshot of the tree
set -o pipefail
if ! (cd "$root" && tar -c --exclude=./build --exclude=./.git .) | tar -x -C "$out/source"; then
  echo "mutants: FAILED, could not copy the tree"
  df -h "$out"
  exit 1
fi

# Share compiled objects between the copies, which differ in one line. Each copy
# builds inside its own tree, so that paths relative to the tree match those of the
# unchanged tree, whose objects a cache set by the caller may already hold.
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$out/ccache} CCACHE_BASEDIR=$root CCACHE_NOHASHDIR=1
fi

# Apply one row to a fresh copy and run its test
run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! cp -r "$out/source" "$dir/tree"; then
    echo "$id no-copy"
    return
  fi

  if [ ! -f "$dir/tree/$file" ]; then
    echo "$id no-file"
    return
  fi

  # Find the drawn line where it was, or moved by at most 50 lines
  local found
  found=$(OLD="$old" LINE="$line" awk '
    { text = $0; gsub(/^[ \t]+|[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] { d = NR - ENVIRON["LINE"]; if (d < 0) d = -d
                             if (d <= 50 && (best == "" || d < bestd)) { best = NR; bestd = d } }
    END { print best }' "$dir/tree/$file")
  if [ -z "$found" ]; then
    rm -rf "$dir/tree"
    echo "$id line-gone"
    return
  fi
  OLD="$old" NEW="$new" LINE="$found" perl -i -pe \
    'if ($. == $ENV{LINE}) { my $o = quotemeta($ENV{OLD}); s/$o/$ENV{NEW}/ }' "$dir/tree/$file"

  timeout "$timeout_s" make -C "$dir/tree" "$test" BUILD=build JOBS=1 > "$dir/log" 2>&1
  local status=$?

  # Keep the log only, so that the copies never hold more than JOBS builds
  rm -rf "$dir/tree/build"
  local result
  if [ $status -eq 0 ]; then
    # A survivor with an equivalence proof is accepted when eqy proves it on this copy
    result=survived
    local proof=$out/source/dv/mutants/equiv/$id.eqy
    if [ -f "$proof" ]; then
      mkdir -p "$dir/eqy"
      sed -e "s|@GOLD@|$out/source/rtl|g" -e "s|@GATE@|$dir/tree/rtl|g" "$proof" > "$dir/eqy/$id.eqy"
      if (cd "$dir/eqy" && timeout "$timeout_s" eqy -f "$id.eqy" > eqy.log 2>&1); then
        result=equivalent
      fi
    fi
  elif [ $status -eq 124 ]; then
    result=timeout
  elif grep -q 'no binary, build failed' "$dir/log"; then
    result=no-build
  elif grep -Eq '\*\*\* \[[^]]*: (test|formal)-[a-z0-9-]+\] Error' "$dir/log"; then
    # Make names the failing recipe: the test's or proof's own run is a kill, any build step is not
    result=killed
  else
    result=no-build
  fi
  rm -rf "$dir/tree"
  echo "$id $result"
}
export -f run_one
export out timeout_s

# Rows of the table, optionally limited to the ids given
rows=$(awk -F'\t' '$1 != "" && $1 != "id" && $1 !~ /^#/ { print }' "$table")
if [ $# -gt 0 ]; then
  rows=$(awk -F'\t' 'NR == FNR { keep[$1] = 1; next } keep[$1]' <(printf '%s\n' "$@") <(echo "$rows"))
fi
case ${MUTANT_SELECT:-all} in
  sim) rows=$(awk -F'\t' '$6 !~ /^formal-/' <<< "$rows") ;;
  formal) rows=$(awk -F'\t' '$6 ~ /^formal-/' <<< "$rows") ;;
  all) ;;
  *) echo "mutants: FAILED, MUTANT_SELECT must be sim, formal or unset"; exit 1 ;;
esac
if [ -z "$rows" ]; then
  echo "mutants: FAILED, no rows selected"
  exit 1
fi

# Each test on the unchanged tree first, in place and one after another, because
# several tests can share a binary
: > "$out/results.txt"
for test in $(cut -f6 <<< "$rows" | sort -u); do
  mkdir -p "$out/baseline-$test"
  echo "mutants: baseline $test"
  if timeout "$timeout_s" make -C "$root" "$test" BUILD="$base_build" JOBS="$jobs" \
      > "$out/baseline-$test/log" 2>&1; then
    echo "baseline-$test survived" >> "$out/results.txt"
  else
    echo "baseline-$test failed" >> "$out/results.txt"
  fi
done

# Then every row in parallel, each on its own copy
echo "$rows" | while IFS=$'\t' read -r id file line kind operator test old new waiver; do
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | while read -r line; do
  echo "mutants: $line"
  echo "$line" >> "$out/results.txt"
done
sort -o "$out/results.txt" "$out/results.txt"

# A test that fails on the unchanged tree makes its kills meaningless
fail=0
while read -r id result; do
  if [ "$result" != survived ]; then
    echo "mutants: FAILED, ${id#baseline-} gives $result on the unchanged tree (log $out/$id/log)"
    tail -n 5 "$out/$id/log" 2>/dev/null
    fail=1
  fi
done < <(grep '^baseline-' "$out/results.txt")

# Summarize, and fail on any survivor that the table does not waive
echo "mutants: id, result, test, waiver"
while read -r id result; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  test=$(cut -f6 <<< "$row")
  waiver=$(cut -f9 <<< "$row")
  echo "mutants: $id $result $test${waiver:+ (waived: $waiver)}"
  case $result in
    killed | equivalent | line-gone | no-build) ;;
    survived) [ -z "$waiver" ] && fail=1 ;;
    *) fail=1 ;;
  esac
done < <(grep -v '^baseline-' "$out/results.txt")
total=$(grep -vc '^baseline-' "$out/results.txt")
killed=$(grep -c ' killed$' "$out/results.txt")
in_play=$(grep -v '^baseline-' "$out/results.txt" | grep -Evc ' (line-gone|no-build)$')
echo "mutants: $killed of $in_play faults in play killed ($total rows)"

# A row that reported nothing is a failure, never a skip
if [ "$total" -ne "$(grep -c . <<< "$rows")" ]; then
  echo "mutants: FAILED, $total results for $(grep -c . <<< "$rows") rows"
  fail=1
fi

# Fewer than 30 faults in play means the table needs a new draw
if [ $# -eq 0 ] && [ "${MUTANT_SELECT:-all}" != formal ] && [ "$in_play" -lt 30 ]; then
  echo "mutants: FAILED, only $in_play faults in play, 30 required"
  fail=1
fi
exit $fail
