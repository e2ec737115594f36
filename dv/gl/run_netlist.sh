#!/usr/bin/env bash
# Netlist test runner

set -u

: "${NETLIST:?NETLIST names no netlist}"
: "${NETLIST_ICARUS:?NETLIST_ICARUS names no netlist}"
: "${NETLIST_DIR:?NETLIST_DIR is not set}"
: "${NETLIST_LIB:?NETLIST_LIB is not set}"
: "${NETLIST_PDK_CELLS:?NETLIST_PDK_CELLS is not set}"
NETLIST_ICARUS_LANES=${NETLIST_ICARUS_LANES:-8}
NETLIST_MEMORY=${NETLIST_MEMORY:-10485760}
NETLIST_CASE=${NETLIST_CASE:-random:1:25}
NETLIST_BUILD_TIMEOUT=${NETLIST_BUILD_TIMEOUT:-3600}
NETLIST_RUN_TIMEOUT=${NETLIST_RUN_TIMEOUT:-3600}
NETLIST_KNOWN_CYCLES=${NETLIST_KNOWN_CYCLES:-1000}
NETLIST_JOBS=${NETLIST_JOBS:-2}
NETLIST_OPT=${NETLIST_OPT:--O0}
VERILATOR=${VERILATOR:-verilator}
IVERILOG=${IVERILOG:-iverilog}
VVP=${VVP:-vvp}
steps=${*:-sram verilator icarus}
gl=dv/gl
sram_models="$gl/tcj_gl_sram.sv $gl/RM_IHPSG13_1P_64x64_c2_bm_bist.sv $gl/RM_IHPSG13_1P_256x64_c2_bm_bist.sv"

passed=0
failed=0
mkdir -p "$NETLIST_DIR"

result() {
  local name=$1 status=$2 start=$3
  local seconds=$(( $(date +%s) - start ))
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    echo "netlist: PASS $name ($seconds s)"
  else
    failed=$((failed + 1))
    echo "netlist: FAIL $name ($seconds s)"
  fi
}

# Run a command under a time and memory limit with its output in a log; a time-out or crash fails
run_logged() {
  local limit=$1 log=$2 measure=()
  shift 2
  [ -x /usr/bin/time ] && measure=(/usr/bin/time -f "netlist: peak memory %M kB, %e s")
  (ulimit -v "$NETLIST_MEMORY" && timeout --kill-after=30 "$limit" "${measure[@]}" "$@") > "$log" 2>&1
  local status=$?
  grep -h "^netlist: peak memory" "$log"
  if [ $status -eq 124 ] || [ $status -eq 137 ]; then
    echo "netlist: time-out after $limit s: $*" | tee -a "$log"
  elif [ $status -ne 0 ]; then
    echo "netlist: exit status $status: $*" | tee -a "$log"
  fi
  return $status
}

# Check a test log for its own PASS line and for no failure line
log_passed() {
  local log=$1 pass_line=$2
  grep -q -x -E "$pass_line" "$log" && ! grep -q -E "^(FAIL|CHECK FAILED|MISMATCH|VVP ERROR|%Error)" "$log"
}

need_tool() {
  command -v "$1" > /dev/null || { echo "netlist: $1 is not installed"; return 1; }
}

need_file() {
  [ -f "$1" ] || { echo "netlist: $1 is missing"; return 1; }
}

# Compare the SRAM macro models with a read-first array through the RAM wrapper
step_sram() {
  local start=$(date +%s) dir=$NETLIST_DIR/sram status=fail
  mkdir -p "$dir"
  echo "netlist: SRAM models against the RAM wrapper (log in $dir)"
  if need_tool "$IVERILOG" && need_tool "$VVP" &&
    run_logged "$NETLIST_BUILD_TIMEOUT" "$dir/build.log" "$IVERILOG" -g2012 -gno-specify -D TCJ_SRAM_IHP \
      -s tcj_gl_sram_tb -o "$dir/sram.vvp" "$gl/tcj_gl_sram_tb.sv" rtl/tcj_ram_sp.sv $sram_models &&
    run_logged "$NETLIST_RUN_TIMEOUT" "$dir/run.log" "$VVP" -n "$dir/sram.vvp"; then
    grep "^sram:" "$dir/run.log"
    log_passed "$dir/run.log" "PASS sram_models" && status=pass
  else
    tail -n 20 "$dir/build.log" "$dir/run.log" 2> /dev/null
  fi
  result sram_models $status "$start"
}

# Verilate one large module alone into a library of its own
build_block() {
  local dir=$1 block=$2
  run_logged "$NETLIST_BUILD_TIMEOUT" "$dir/block_$block.log" "$VERILATOR" --cc --build --build-jobs 1 \
    --lib-create "$block" --top-module "$block" --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
    -MAKEFLAGS "OPT_FAST=$NETLIST_OPT OPT_SLOW=$NETLIST_OPT OPT_GLOBAL=$NETLIST_OPT" \
    $sram_models "$dir/modules/$block.v" -y "$dir/modules" +libext+.v -Mdir "$dir/obj/$block" > /dev/null
  local status=$?
  echo "netlist: block $block $([ $status -eq 0 ] && echo built || echo FAILED), $(grep -h "^netlist: peak" "$dir/block_$block.log" | cut -d' ' -f3-)"
  return $status
}

# Build the top-level C++ bench against the netlist with its cells written as assignments, and run one case
step_verilator() {
  local start=$(date +%s) dir=$NETLIST_DIR/verilator status=fail
  local name seed events
  IFS=: read -r name seed events <<< "$NETLIST_CASE"
  mkdir -p "$dir"
  echo "netlist: top-level test $name seed $seed in Verilator on $NETLIST (logs in $dir)"
  if need_tool "$VERILATOR" && need_file "$NETLIST" && need_file "$NETLIST_LIB"; then
    echo "netlist: writing the cells as assignments, one file per module"
    rm -rf "$dir/modules" "$dir/obj"
    mkdir -p "$dir/obj"
    if run_logged "$NETLIST_BUILD_TIMEOUT" "$dir/cells.log" python3 "$gl/tcj_gl_cells.py" "$NETLIST_LIB" "$NETLIST" \
      "$dir/modules" --split --plain-ports --blocks "$dir/blocks.txt"; then
      grep "^cells: .* listed" "$dir/cells.log"

      # Build the large modules apart, because Verilator needs about 10 kB for every cell it holds and
      # gives each instance of a module its own copy
      local blocks=() block_failed=0 running=0 block
      mapfile -t blocks < "$dir/blocks.txt"
      local build_start=$(date +%s)
      for block in "${blocks[@]}"; do
        if [ $running -ge "$NETLIST_JOBS" ]; then
          wait -n || block_failed=1
          running=$((running - 1))
        fi
        build_block "$dir" "$block" &
        running=$((running + 1))
      done
      while [ $running -gt 0 ]; do
        wait -n || block_failed=1
        running=$((running - 1))
      done
      echo "netlist: ${#blocks[@]} large modules built in $(( $(date +%s) - build_start )) s"

      # Build the rest with the bench and link the blocks' libraries
      local wrappers=() libraries=()
      for block in "${blocks[@]}"; do
        wrappers+=("$dir/obj/$block/$block.sv")
        libraries+=("$dir/obj/$block/lib$block.a")
      done
      if [ $block_failed -eq 0 ] && echo "netlist: verilating the rest of the netlist with the bench" &&
        run_logged "$NETLIST_BUILD_TIMEOUT" "$dir/build.log" "$VERILATOR" --cc --exe --build \
        --build-jobs "$NETLIST_JOBS" --top-module tcj_top --prefix Vtcj_top --vpi --x-assign unique --x-initial unique \
        -Wno-fatal -Wno-lint -Wno-style \
        -MAKEFLAGS "OPT_FAST=$NETLIST_OPT OPT_SLOW=$NETLIST_OPT OPT_GLOBAL=$NETLIST_OPT" \
        -CFLAGS "-std=c++17 -I$PWD/dv/model -I$PWD/sw/include -I$PWD/dv/tb" \
        $sram_models "${wrappers[@]}" "$dir/modules/tcj_top.v" -y "$dir/modules" +libext+.v "${libraries[@]}" \
        -Mdir "$dir/obj/top" -o Vtcj_tb $NETLIST_TB_SRCS; then
        echo "netlist: built in $(( $(date +%s) - build_start )) s, running +test=$name +seed=$seed"
        local args=("+test=$name" "+seed=$seed")
        [ -n "${events:-}" ] && args+=("+events=$events")
        run_logged "$NETLIST_RUN_TIMEOUT" "$dir/run.log" "$dir/obj/top/Vtcj_tb" "${args[@]}"
        local code=$?
        grep -E "^\[|^PASS|^FAIL|^MISMATCH|^CHECK FAILED" "$dir/run.log" | tail -n 12
        [ $code -eq 0 ] && log_passed "$dir/run.log" "PASS $name seed $seed (.*)" && status=pass
      else
        grep -h -E "%Error|Killed|std::bad_alloc" "$dir"/block_*.log "$dir/build.log" 2> /dev/null | head -n 10
      fi
    else
      tail -n 20 "$dir/cells.log"
    fi
  fi
  result "verilator_$name" $status "$start"
}

# Compile the netlist with the PDK cell models in Icarus and run the reset and upset tests from unknown state
step_icarus() {
  local start=$(date +%s) dir=$NETLIST_DIR/icarus
  mkdir -p "$dir"
  echo "netlist: Icarus with the PDK cell models, from unknown state, on $NETLIST_ICARUS (logs in $dir)"
  local built=no netlist=$NETLIST_ICARUS cut=yes
  if ! need_file "$NETLIST_ICARUS" || ! need_file "$NETLIST_LIB"; then
    echo "netlist: make netlist-synth-corner writes the corner build's netlist"
    cut=no
  fi
  if [ $cut = yes ] && [ -n "${NETLIST_EMPTY:-}" ]; then
    local tie=()
    [ "${NETLIST_TIE_LOW:-1}" = 1 ] && tie=(--tie-low)
    echo "netlist: emptying $NETLIST_EMPTY"
    netlist=$dir/reduced.v
    run_logged "$NETLIST_BUILD_TIMEOUT" "$dir/cut.log" python3 "$gl/tcj_gl_cut.py" "$NETLIST_ICARUS" "$netlist" \
      "${tie[@]}" --empty $NETLIST_EMPTY || cut=no
    cat "$dir/cut.log"
  fi

  # Merge the buffers into their inputs, because Icarus needs about 9.6 kB for every cell
  if [ $cut = yes ]; then
    echo "netlist: merging the buffers"
    if run_logged "$NETLIST_BUILD_TIMEOUT" "$dir/merge.log" python3 "$gl/tcj_gl_cells.py" --keep-cells "$NETLIST_LIB" \
      "$netlist" "$dir/merged.v"; then
      grep "^cells: .* written" "$dir/merge.log"
      netlist=$dir/merged.v
    else
      tail -n 20 "$dir/merge.log"
      cut=no
    fi
  fi
  if [ $cut = yes ] && need_tool "$IVERILOG" && need_tool "$VVP" &&
    need_file "$NETLIST_PDK_CELLS/sg13g2_udp.v" && need_file "$NETLIST_PDK_CELLS/sg13g2_stdcell.v"; then
    echo "netlist: compiling the netlist in Icarus"
    if run_logged "$NETLIST_BUILD_TIMEOUT" "$dir/build.log" "$IVERILOG" -g2012 -gno-specify \
      -P "tcj_gl_tb.LANES=$NETLIST_ICARUS_LANES" -P "tcj_gl_tb.KNOWN_CYCLES=$NETLIST_KNOWN_CYCLES" -s tcj_gl_tb \
      -o "$dir/tb.vvp" "$NETLIST_PDK_CELLS/sg13g2_udp.v" "$NETLIST_PDK_CELLS/sg13g2_stdcell.v" $sram_models \
      "$netlist" "$gl/tcj_gl_tb.sv"; then
      built=yes
      echo "netlist: compiled in $(( $(date +%s) - start )) s"
    else
      grep -v "sorry: ifnone" "$dir/build.log" | tail -n 30
    fi
  fi
  for test in reset_known tmr_upset; do
    local test_start=$(date +%s) status=fail
    if [ $built = yes ]; then
      echo "netlist: running $test"
      run_logged "$NETLIST_RUN_TIMEOUT" "$dir/$test.log" "$VVP" -n "$dir/tb.vvp" "+test=$test"
      local code=$?
      grep -E "^\[|^CHECK FAILED|^PASS|^FAIL" "$dir/$test.log" | tail -n 30
      [ $code -eq 0 ] && log_passed "$dir/$test.log" "PASS $test" && status=pass
    fi
    result "icarus_$test" $status "$test_start"
  done
}

for step in $steps; do
  case $step in
    sram) step_sram ;;
    verilator) step_verilator ;;
    icarus) step_icarus ;;
    *)
      echo "netlist: unknown step $step"
      failed=$((failed + 1))
      ;;
  esac
done

echo "netlist: $passed passed, $failed failed"
if [ $failed -eq 0 ] && [ $passed -gt 0 ]; then
  echo "PASS netlist-test"
else
  echo "FAIL netlist-test"
  exit 1
fi
