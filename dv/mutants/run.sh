#!/usr/bin/env bash
# Apply each planted fault of the table to a copy of the tree and run its test
# Usage: run.sh TABLE OUTPUT_DIR JOBS [ID...]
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
  local start=$SECONDS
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

    # Or when a sequential equivalence check from reset passes: the mutated module is renamed
    # with a _gate suffix and compared with the unchanged one in a harness of its own
    local miter=$out/source/dv/mutants/equiv/$id.sby
    if [ -f "$miter" ]; then
      mkdir -p "$dir/sby"
      sed -E 's/^module ([a-z0-9_]+)$/module \1_gate/' "$dir/tree/$file" > "$dir/sby/gate.sv"
      sed -e "s|@GOLD@|$out/source/rtl|g" -e "s|@GATE@|$dir/sby/gate.sv|g" \
        -e "s|@EQUIV@|$out/source/dv/mutants/equiv|g" "$miter" > "$dir/sby/$id.sby"
      if (cd "$dir/sby" && timeout "$timeout_s" sby -f "$id.sby" > sby.log 2>&1); then
        result=equivalent
      fi
    fi
  elif [ $status -eq 124 ]; then
    result=timeout
  elif grep -q 'no binary, build failed' "$dir/log"; then
    result=no-build
  elif grep -Eq '\*\*\* \[[^]]*: (test|formal)-[a-z0-9_-]+\] Error' "$dir/log"; then
    # Make names the failing recipe: the test's or proof's own run is a kill, any build
    # step is not. A proof kills only with a counterexample; a failed induction step, a
    # time limit or an unreached cover leaves the row undecided.
    result=killed
    if [[ $test == formal-* ]] && ! grep -q 'DONE (FAIL' "$dir/log"; then
      result=undecided
    fi
  else
    result=no-build
  fi
  rm -rf "$dir/tree"
  echo "$id $result $((SECONDS - start))"
}

# Run the given tests on the unchanged tree, in place, one after another. A proof that
# passed in the same build after the last change to the RTL and proofs is not run again.
run_baselines() {
  local test stamp
  for test in "$@"; do
    local start=$SECONDS
    mkdir -p "$out/baseline-$test"
    stamp=$(ls "$base_build"/formal/*/"$test".passed 2>/dev/null | head -n 1)
    if [ -n "$stamp" ] && [ -z "$(find "$root/rtl" "$root/dv/formal" -newer "$stamp" -print -quit)" ]; then
      echo "$test passed in $stamp" > "$out/baseline-$test/log"
      echo "baseline-$test survived 0"
      continue
    fi
    if timeout "$timeout_s" make -C "$root" "$test" BUILD="$base_build" JOBS=1 \
        > "$out/baseline-$test/log" 2>&1; then
      echo "baseline-$test survived $((SECONDS - start))"
    else
      echo "baseline-$test failed $((SECONDS - start))"
    fi
  done
}

# One job of the pool: a list of baselines, or one row
run_job() {
  if [ "$1" = baseline ]; then
    shift
    run_baselines $1
  else
    shift
    run_one "$@"
  fi
}
export -f run_one run_baselines run_job
export out timeout_s root base_build

# Let a copy of the 8-port build compare its generated headers with the unchanged one
export MUTANT_BASE_OBJ=$base_build/top/obj_8p

# Rows of the table, optionally limited to the ids given
rows=$(awk -F'\t' '$1 != "" && $1 != "id" && $1 !~ /^#/ { print }' "$table")
if [ $# -gt 0 ]; then
  rows=$(awk -F'\t' 'NR == FNR { keep[$1] = 1; next } keep[$1]' <(printf '%s\n' "$@") <(echo "$rows"))
fi
if [ -z "$rows" ]; then
  echo "mutants: FAILED, no rows selected"
  exit 1
fi
tests=$(cut -f6 <<< "$rows" | sort -u)

# One pool of jobs, the baselines first: the simulation tests in one job, because several
# share a binary, then each proof in a job of its own, then every row on its own copy. Rows
# start longest first, so that no long row runs alone at the end: those that an equivalence
# proof closes, then proof rows, then the rest in table order.
{
  sim_tests=$(grep -v '^formal-' <<< "$tests" | tr '\n' ' ')
  if [ -n "$sim_tests" ]; then
    printf '%s\0' baseline "$sim_tests" '' '' '' '' ''
  fi
  for test in $(grep '^formal-' <<< "$tests"); do
    printf '%s\0' baseline "$test" '' '' '' '' ''
  done
  equiv=$(ls "$out/source/dv/mutants/equiv" | sed -n 's/^\(M[0-9]*\)\.\(eqy\|sby\)$/\1/p' | tr '\n' ' ')
  awk -F'\t' -v equiv=" $equiv" '{ print (index(equiv, " " $1 " ") ? 0 : $6 ~ /^formal-/ ? 1 : 2) "\t" $0 }' \
    <<< "$rows" | sort -s -n -k1,1 | cut -f2- |
    while IFS=$'\t' read -r id file line kind operator test old new waiver; do
      printf '%s\0' row "$id" "$file" "$line" "$test" "$old" "$new"
    done
} | xargs -0 -n 7 -P "$jobs" bash -c 'run_job "$@"' _ | while read -r id result seconds; do
  echo "mutants: $id $result${seconds:+ ($seconds s)}"
  echo "$id $result" >> "$out/results.txt"
done
sort -o "$out/results.txt" "$out/results.txt"

# A test that fails on the unchanged tree makes its kills meaningless
fail=0
for test in $tests; do
  result=$(awk -v id="baseline-$test" '$1 == id { print $2 }' "$out/results.txt")
  if [ "$result" != survived ]; then
    echo "mutants: FAILED, $test gives ${result:-no result} on the unchanged tree" \
      "(log $out/baseline-$test/log)"
    tail -n 5 "$out/baseline-$test/log" 2>/dev/null
    fail=1
  fi
done

# Summarize, and fail on any survivor that the table does not waive
echo "mutants: id, result, test, waiver"
waived=0
while read -r id result; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  test=$(cut -f6 <<< "$row")
  waiver=$(cut -f9 <<< "$row")
  echo "mutants: $id $result $test${waiver:+ (waived: $waiver)}"
  case $result in
    killed | equivalent | line-gone | no-build) ;;
    survived) if [ -n "$waiver" ]; then waived=$((waived + 1)); else fail=1; fi ;;
    *) fail=1 ;;
  esac
done < <(grep -v '^baseline-' "$out/results.txt")

# Counts by result
results=$(grep -v '^baseline-' "$out/results.txt")
count() { grep -c " $1\$" <<< "$results"; }
total=$(grep -c . <<< "$results")
in_play=$(grep -Evc ' (line-gone|no-build)$' <<< "$results")
echo "mutants: $total rows, $in_play in play: $(count killed) killed, $(count equivalent) proved" \
  "equivalent, $waived survived and waived, $(( $(count survived) - waived )) survived unwaived," \
  "$(count undecided) undecided, $(count timeout) timed out; not in play: $(count line-gone)" \
  "line gone, $(count no-build) no build"

# A row that reported nothing is a failure, never a skip
if [ "$total" -ne "$(grep -c . <<< "$rows")" ]; then
  echo "mutants: FAILED, $total results for $(grep -c . <<< "$rows") rows"
  fail=1
fi

# Fewer than 30 faults in play means the table needs a new draw
if [ $# -eq 0 ] && [ "$in_play" -lt 30 ]; then
  echo "mutants: FAILED, only $in_play faults in play, 30 required"
  fail=1
fi
exit $fail
