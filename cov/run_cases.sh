#!/usr/bin/env bash
# Coverage case runner

set -u
binary=$1
data=$2
logs=$3
jobs=$4
shift 4

if [ ! -x "$binary" ]; then
  echo "cov: $binary is missing"
  exit 1
fi
mkdir -p "$data" "$logs"
rm -f "$data"/*.dat "$logs"/*.log "$logs"/*.result

# Run one case given as name:seed or name:seed:events, with its own data file
run_case() {
  local binary=$1 data=$2 logs=$3 spec=$4
  local name seed events log args
  IFS=: read -r name seed events <<< "$spec"
  log="$logs/$name-$seed.log"
  args=("+test=$name" "+seed=$seed" "+verilator+coverage+file+$data/$name-$seed.dat")
  [ -n "${events:-}" ] && args+=("+events=$events")
  echo "run  $name seed $seed"
  if "$binary" "${args[@]}" > "$log" 2>&1 && [ -s "$data/$name-$seed.dat" ]; then
    echo "PASS $name seed $seed"
    echo pass > "$log.result"
  else
    echo "FAIL $name seed $seed (log $log)"
    echo fail > "$log.result"
  fi
}
export -f run_case

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_case "$0" "$1" "$2" "$3"' "$binary" "$data" "$logs" {}

# Count the results
passed=$(cat "$logs"/*.result 2>/dev/null | grep -c '^pass$')
failed=$(( $# - passed ))
echo "cov: $passed cases passed, $failed failed"
[ "$failed" -eq 0 ]
