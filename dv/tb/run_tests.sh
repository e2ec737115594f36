#!/usr/bin/env bash
# Testbench case runner

set -u
binary=$1
logs=$2
jobs=$3
shift 3

if [ ! -x "$binary" ]; then
  echo "tb: $binary is missing"
  exit 1
fi
mkdir -p "$logs"

# Run one case given as name:seed or name:seed:events
run_case() {
  local binary=$1 logs=$2 spec=$3
  local name seed events log args start
  IFS=: read -r name seed events <<< "$spec"
  log="$logs/$name-$seed.log"

  # Skip the case once another has failed, when asked to stop at a failure
  if [ -n "${TB_STOP_AT_FAIL:-}" ] && [ -e "$logs/stopped" ]; then
    echo "SKIP $name seed $seed (stopped after a failure)"
    echo skip > "$log.result"
    return
  fi
  args=("+test=$name" "+seed=$seed")
  [ -n "${events:-}" ] && args+=("+events=$events")
  echo "run  $name seed $seed"
  start=$SECONDS
  if "$binary" "${args[@]}" > "$log" 2>&1; then
    echo "PASS $name seed $seed ($((SECONDS - start)) s)"
    echo pass > "$log.result"
  else
    echo "FAIL $name seed $seed after $((SECONDS - start)) s (log $log)"
    grep -m 4 -E "^MISMATCH|^CHECK FAILED|aborted|assertion|%Error" "$log" | sed 's/^/     /'
    echo fail > "$log.result"
    [ -n "${TB_STOP_AT_FAIL:-}" ] && touch "$logs/stopped"
  fi
  grep -E "^(LATENCY|DEAD TIME|PLAYBACK DEAD TIME)" "$log" | sed 's/^/     /'
}
export -f run_case

rm -f "$logs"/*.result "$logs/stopped"
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_case "$0" "$1" "$2"' "$binary" "$logs" {}

# Count the results
passed=$(cat "$logs"/*.result 2>/dev/null | grep -c '^pass$')
failed=$(( $# - passed ))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
