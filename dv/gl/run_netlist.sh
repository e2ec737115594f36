#!/usr/bin/env bash
# Netlist test runner

set -u

: "${NETLIST:?NETLIST names no netlist}"
: "${NETLIST_DIR:?NETLIST_DIR is not set}"
: "${NETLIST_LIB:?NETLIST_LIB is not set}"
: "${NETLIST_PDK_CELLS:?NETLIST_PDK_CELLS is not set}"
NETLIST_LANES=${NETLIST_LANES:-16}
NETLIST_CASE=${NETLIST_CASE:-random:1:25}
NETLIST_BUILD_TIMEOUT=${NETLIST_BUILD_TIMEOUT:-3600}
NETLIST_RUN_TIMEOUT=${NETLIST_RUN_TIMEOUT:-3600}
NETLIST_KNOWN_CYCLES=${NETLIST_KNOWN_CYCLES:-1000}
NETLIST_JOBS=${NETLIST_JOBS:-2}
NETLIST_OPT=${NETLIST_OPT:--O0}
VERILATOR=${VERILATOR:-verilator}
YOSYS=${YOSYS:-yosys}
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

# Run a command under a time limit with its output in a log; a time-out or crash fails
run_logged() {
  local limit=$1 log=$2
  shift 2
  timeout --kill-after=30 "$limit" "$@" > "$log" 2>&1
  local status=$?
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

# Build the top-level C++ bench against the netlist with cell models written from the Liberty file, and run one case
step_verilator() {
  local start=$(date +%s) dir=$NETLIST_DIR/verilator status=fail
  local name seed events
  IFS=: read -r name seed events <<< "$NETLIST_CASE"
  mkdir -p "$dir"
  echo "netlist: top-level test $name seed $seed in Verilator (logs in $dir)"
  if need_tool "$VERILATOR" && need_tool "$YOSYS" && need_file "$NETLIST" && need_file "$NETLIST_LIB"; then
    echo "netlist: writing the cell models from $(basename "$NETLIST_LIB")"
    if run_logged "$NETLIST_BUILD_TIMEOUT" "$dir/cells.log" "$YOSYS" -q \
      -p "read_liberty -ignore_miss_func $NETLIST_LIB; write_verilog -noattr $dir/cells.v"; then
      echo "netlist: verilating the netlist with the bench"
      local build_start=$(date +%s)
      if run_logged "$NETLIST_BUILD_TIMEOUT" "$dir/build.log" "$VERILATOR" --cc --exe --build --build-jobs "$NETLIST_JOBS" \
        --top-module tcj_top --prefix Vtcj_top --vpi --x-assign unique --x-initial unique \
        -Wno-fatal -Wno-lint -Wno-style \
        -MAKEFLAGS "OPT_FAST=$NETLIST_OPT OPT_SLOW=$NETLIST_OPT OPT_GLOBAL=$NETLIST_OPT" \
        -CFLAGS "-std=c++17 -I$PWD/dv/model -I$PWD/sw/include -I$PWD/dv/tb" \
        "$dir/cells.v" $sram_models "$NETLIST" -Mdir "$dir/obj" -o Vtcj_tb $NETLIST_TB_SRCS; then
        echo "netlist: built in $(( $(date +%s) - build_start )) s, running +test=$name +seed=$seed"
        local args=("+test=$name" "+seed=$seed")
        [ -n "${events:-}" ] && args+=("+events=$events")
        local run_start=$(date +%s)
        run_logged "$NETLIST_RUN_TIMEOUT" "$dir/run.log" "$dir/obj/Vtcj_tb" "${args[@]}"
        local code=$?
        echo "netlist: ran in $(( $(date +%s) - run_start )) s"
        grep -E "^\[|^PASS|^FAIL|^MISMATCH|^CHECK FAILED" "$dir/run.log" | tail -n 12
        [ $code -eq 0 ] && log_passed "$dir/run.log" "PASS $name seed $seed (.*)" && status=pass
      else
        tail -n 30 "$dir/build.log"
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
  echo "netlist: Icarus with the PDK cell models, from unknown state (logs in $dir)"
  local built=no netlist=$NETLIST cut=yes
  if [ -n "${NETLIST_EMPTY:-}" ]; then
    local tie=()
    [ "${NETLIST_TIE_LOW:-1}" = 1 ] && tie=(--tie-low)
    echo "netlist: emptying $NETLIST_EMPTY"
    netlist=$dir/reduced.v
    run_logged "$NETLIST_BUILD_TIMEOUT" "$dir/cut.log" python3 "$gl/tcj_gl_cut.py" "$NETLIST" "$netlist" \
      "${tie[@]}" --empty $NETLIST_EMPTY || cut=no
    cat "$dir/cut.log"
  fi
  if [ $cut = yes ] && need_tool "$IVERILOG" && need_tool "$VVP" && need_file "$netlist" &&
    need_file "$NETLIST_PDK_CELLS/sg13g2_udp.v" && need_file "$NETLIST_PDK_CELLS/sg13g2_stdcell.v"; then
    echo "netlist: compiling the netlist in Icarus"
    if run_logged "$NETLIST_BUILD_TIMEOUT" "$dir/build.log" "$IVERILOG" -g2012 -gno-specify \
      -P "tcj_gl_tb.LANES=$NETLIST_LANES" -P "tcj_gl_tb.KNOWN_CYCLES=$NETLIST_KNOWN_CYCLES" -s tcj_gl_tb \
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

echo "netlist: $NETLIST"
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
