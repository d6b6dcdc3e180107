#!/usr/bin/env bash
# Apply each planted fault of the table to a copy of the tree and run its test
# Usage: run.sh TABLE OUTPUT_DIR JOBS [ID...]
set -u
table=$(realpath "$1")
out=$(realpath -m "$2")
jobs=$3
shift 3
root=$(realpath "$(dirname "$0")/../..")
timeout_s=${MUTANT_TIMEOUT:-900}
mkdir -p "$out"

# Share compiled objects between the copies, which differ in one line
if command -v ccache >/dev/null 2>&1; then
  export OBJCACHE=ccache CCACHE_DIR=$out/ccache CCACHE_BASEDIR=$out CCACHE_NOHASHDIR=1
fi

run_one() {
  local id=$1 file=$2 line=$3 test=$4 old=$5 new=$6
  local dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir/tree"
  (cd "$root" && tar -c --exclude=./build --exclude=./.git .) | tar -x -C "$dir/tree"
  if [ "$id" = baseline ]; then
    timeout "$timeout_s" make -C "$dir/tree" "$test" BUILD="$dir/build" JOBS=1 > "$dir/log" 2>&1
    echo "baseline-$test $?"
    return
  fi

  # Check that the drawn line is still there, then plant the fault
  local current
  current=$(sed -n "${line}p" "$dir/tree/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$old" ]; then
    echo "$id line-gone"
    return
  fi
  OLD="$old" NEW="$new" LINE="$line" perl -i -pe \
    'if ($. == $ENV{LINE}) { my $o = quotemeta($ENV{OLD}); s/$o/$ENV{NEW}/ }' "$dir/tree/$file"

  timeout "$timeout_s" make -C "$dir/tree" "$test" BUILD="$dir/build" JOBS=1 > "$dir/log" 2>&1
  local status=$?
  if [ $status -eq 124 ]; then
    echo "$id timeout"
  elif [ $status -ne 0 ]; then
    # Make names the failing recipe: the test's own run is a kill, any build step is not
    if grep -q 'no binary, build failed' "$dir/log"; then
      echo "$id no-build"
    elif grep -Eq '\*\*\* \[[^]]*: test-[a-z0-9-]+\] Error' "$dir/log"; then
      echo "$id killed"
    else
      echo "$id no-build"
    fi
  else
    echo "$id survived"
  fi
}
export -f run_one
export out root timeout_s

# Every test must pass on the unchanged tree first, or a kill means nothing
rows=$(awk -F'\t' '$1 != "" && $1 != "id" && $1 !~ /^#/ { print }' "$table")
if [ $# -gt 0 ]; then
  rows=$(awk -F'\t' 'NR == FNR { keep[$1] = 1; next } keep[$1]' <(printf '%s\n' "$@") <(echo "$rows"))
fi
for test in $(cut -f6 <<< "$rows" | sort -u); do
  echo "mutants: baseline $test"
  result=$(run_one baseline "" "" "$test" "" "")
  if [ "${result##* }" != 0 ]; then
    echo "mutants: FAILED, $test does not pass on the unchanged tree (log $out/baseline/log)"
    exit 1
  fi
done

# Rows of the table, optionally limited to the ids given
echo "$rows" | while IFS=$'\t' read -r id file line kind operator test old new waiver; do
  if [ $# -gt 0 ] && ! printf '%s\n' "$@" | grep -qx "$id"; then
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$test" "$old" "$new"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _ | sort > "$out/results.txt"

# Summarize, and fail on any survivor that the table does not waive
fail=0
echo "mutants: id, result, test, waiver"
while read -r id result; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  test=$(cut -f6 <<< "$row")
  waiver=$(cut -f9 <<< "$row")
  echo "mutants: $id $result $test ${waiver:+waived: $waiver}"
  case $result in
    killed | line-gone | no-build) ;;
    *) [ -z "$waiver" ] && fail=1 ;;
  esac
done < "$out/results.txt"
total=$(wc -l < "$out/results.txt")
killed=$(grep -c ' killed$' "$out/results.txt")
echo "mutants: $killed of $total killed"
exit $fail
