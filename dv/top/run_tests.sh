#!/usr/bin/env bash
# Run every top-level test in parallel and summarize
# Usage: run_tests.sh BINARY OUTPUT_DIR JOBS [PLUSARGS...]
# Set TESTS to a space-separated list of names to run only those tests.
set -u
binary=$1
out=$2
jobs=$3
shift 3
plusargs=("$@")

mkdir -p "$out/logs"
rm -f "$out"/logs/*.log "$out"/targets.part.*
if [ ! -x "$binary" ]; then
  echo "test-top: $binary is missing"
  echo "0 passed, 1 failed"
  exit 1
fi

# Start the long target runs first. Random tests run on three fixed seeds, the others on one.
mapfile -t names < <("$binary" --list | grep '^target_'; "$binary" --list | grep -v '^target_')
if [ -n "${TESTS:-}" ]; then
  wanted=" $TESTS "
  chosen=()
  for name in "${names[@]}"; do
    [[ $wanted == *" $name "* ]] && chosen+=("$name")
  done
  # A listed test that the binary does not know is a failure, never a skip
  for name in $TESTS; do
    [[ " ${names[*]} " == *" $name "* ]] || chosen+=("$name")
  done
  names=("${chosen[@]}")
fi
tests=()
for name in "${names[@]}"; do
  case $name in
    random_*) tests+=("$name:1" "$name:2" "$name:3") ;;
    *) tests+=("$name:1") ;;
  esac
done
echo "test-top: $(basename "$binary"), ${#tests[@]} tests, $jobs jobs"

# The wall-clock limit only stops a process that hangs outside simulated time, which the
# testbench's cycle watchdog cannot see. A 32-port target run takes over 15 minutes on a
# loaded two-CPU machine, so the limit is an hour.
wall_limit=3600
run_one() {
  local name=${1%:*}
  local seed=${1#*:}
  local log="$out/logs/$name.$seed.log"
  local start=$SECONDS
  local status=0
  timeout "$wall_limit" "$binary" --test "$name" --seed "$seed" --targets-out "$out/targets.part.$name" "${plusargs[@]}" \
    >"$log" 2>&1 || status=$?
  if [ "$status" -eq 0 ]; then
    echo "PASS $name seed $seed ($((SECONDS - start)) s)"
    return
  fi

  # Name the failure even when the log has no line of its own
  local reason
  reason=$(grep -m1 -E '^FAIL|%Error' "$log" | cut -c1-300 || true)
  if [ "$status" -eq 124 ]; then
    reason="stopped by the wall-clock limit of $wall_limit s${reason:+, $reason}"
  elif [ -z "$reason" ]; then
    reason="exit status $status"
  fi
  echo "FAIL $name seed $seed ($reason, $((SECONDS - start)) s, log $log)"
}
export -f run_one
export binary out wall_limit
export PLUSARGS_LIST="${plusargs[*]:-}"

# Print each result as it arrives and keep it for the count
: >"$out/results.txt"
while IFS= read -r line; do
  echo "$line"
  echo "$line" >>"$out/results.txt"
done < <(printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c 'plusargs=($PLUSARGS_LIST); run_one {}')
results=$(cat "$out/results.txt")

cat "$out"/targets.part.* 2>/dev/null | sort >"$out/targets.txt"
echo "target figures:"
sed 's/^/  /' "$out/targets.txt"

passed=$(grep -c '^PASS' <<<"$results")
failed=$(grep -c '^FAIL' <<<"$results")
expected=${#tests[@]}
if [ $((passed + failed)) -ne "$expected" ]; then
  failed=$((expected - passed))
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
