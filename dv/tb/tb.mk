# Top-level testbench

TB_DIR := dv/tb
TB_SRCS := $(TB_DIR)/tcj_tb_main.cpp $(TB_DIR)/tcj_bench.cpp $(TB_DIR)/tcj_tests.cpp
TB_SRCS += $(TB_DIR)/tcj_tests_spy.cpp $(TB_DIR)/tcj_tests_timing.cpp
TB_HDRS := $(TB_DIR)/tcj_bench.h $(TB_DIR)/tcj_tests.h $(TB_DIR)/tcj_spy_model.h
TB_MODEL_SRCS := dv/model/tcj_model.cpp dv/model/tcj_evgen.cpp dv/model/tcj_dump.cpp
TB_CORNERS := eta16 eta64 phi32 phi128 win7 win11 jet6 jet16 small
TB_TESTS := random random_faults back_to_back phi_wrap plateau_phi_zero saturation slip_late slip_early slip_out \
	valid_drop crc_error lut_write_armed arm_two_updates arm_lock_pslverr arm_late arm_cancel \
	marker_late marker_early marker_missing resync_drain marker_event_edge timing_reset_edges resync_strobe_edges \
	marker_strobe_edges hard_reset_traffic \
	soft_reset_traffic parity parity_first_row edge_jets_back_to_back registers latency dead_time
TB_TESTS += spy_freeze_bunch spy_freeze_flags play_self_test play_live_lanes play_mid_event spy_resets \
	spy_soft_reset_frame spy_registers spy_random
TB_TESTS += play_frame_spy play_frame_spy_cases tmr_spy_settings tmr_spy_lane_edge spy_window_reset
TB_RANDOM_SEEDS ?= 2 3
TB_CORNER_CASES ?= random:1:60 random_faults:1:60 back_to_back:1:40 latency:1 plateau_u:1 plateau_cluster:1 \
	plateau_shapes:1 plateau_random:1:200
# The spy's buffers and held counts follow N_ETA
TB_CORNER_SPY_CASES := spy_freeze_bunch:1 spy_freeze_flags:1 play_self_test:1 play_live_lanes:1 play_mid_event:1 \
	spy_resets:1 spy_soft_reset_frame:1 spy_registers:1 spy_random:1 play_frame_spy:1 play_frame_spy_cases:1 \
	spy_window_reset:1 tmr_upset:1 tmr_two_copies:1 tmr_double_upset:1 tmr_swap_edge:1 tmr_spy_settings:1 \
	spy_window_freeze_edge:1 spy_frame_playback:1 spy_window_refused:1 spy_in_lanes:1 spy_window_first_edge:1 \
	spy_arm_event_edges:1 play_read_ahead_edges:1 window_spy_back_to_back:1 spy_window_reset_edges:1
TB_CORNER_CASES_eta16 := $(TB_CORNER_SPY_CASES)
TB_CORNER_CASES_eta64 := $(TB_CORNER_SPY_CASES)
# The window and ARM edges around a swap follow N_ETA and the frame slot
TB_CORNER_CASES_small := window_swap:1 window_swap_cancel:1 arm_boundary:1 window_event_edges:1
TB_JOBS ?= 2
TB_VERILATOR ?= verilator
# Schedule checks at elaboration stop the build, although other warnings do not.
# The cold code (construction, initial values, settling) runs once per case, so
# it is compiled at -O0, which takes half the compile time of -O1.
TB_VFLAGS := --cc --exe --build --build-jobs 2 --top-module tcj_top --prefix Vtcj_top \
	--vpi $(TB_DIR)/tcj_tb_public.vlt \
	--assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	-Werror-USERERROR -Werror-USERFATAL \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
	-CFLAGS "-std=c++17 -I$(abspath dv/model) -I$(abspath sw/include) -I$(abspath $(TB_DIR))"

# Jet seed, pile-up rounding and triplication tests; the copies are written through VPI
TB_SRCS += $(TB_DIR)/tcj_tests_jet.cpp $(TB_DIR)/tcj_tests_tmr.cpp $(TB_DIR)/tcj_tests_lock.cpp $(TB_DIR)/tcj_upset.cpp
TB_HDRS += $(TB_DIR)/tcj_upset.h $(TB_DIR)/tcj_tb_public.vlt
TB_TESTS += pileup_rounding tmr_upset tmr_two_copies tmr_double_upset tmr_swap_edge
# One seed per plateau, directed and random, on every build
TB_PLATEAU_TESTS := plateau_u plateau_cluster plateau_shapes plateau_random
TB_TESTS += $(TB_PLATEAU_TESTS)
TB_TESTS += tmr_lock_open tmr_lock_armed tmr_lock_refill tmr_lock_swap_edge tmr_lock_advance tmr_lock_window

# RAM window wait states, refusals and read-after-write across the bank lock and the resets, and writes cut by rst_n
TB_SRCS += $(TB_DIR)/tcj_tests_window.cpp
TB_TESTS += window_timing window_sequences window_refused window_lock window_cancel window_resets window_write_reset

# Window accesses at each edge around a bank swap, its cancel and its unlock, and ARM boundary values
TB_TESTS += window_swap window_swap_cancel arm_boundary
# Window accesses cut by rst_n for one edge, and set up at every edge of an event on rows 0, 1 and N_ETA - 1
TB_TESTS += window_reset_edges window_event_edges
# Spy window accesses at the freeze edge, during playback, at refused addresses, on every lane, at edge R and cut by rst_n
TB_SRCS += $(TB_DIR)/tcj_tests_spy_window.cpp
TB_SPY_WINDOW_TESTS := spy_window_freeze_edge spy_frame_playback spy_window_refused spy_in_lanes spy_window_first_edge \
	spy_arm_event_edges play_read_ahead_edges window_spy_back_to_back spy_window_reset_edges
TB_TESTS += $(TB_SPY_WINDOW_TESTS)

# Plateau ties across closing strips, the tracker's worst case back to back, resets with plateaus open and the eta edges
TB_SRCS += $(TB_DIR)/tcj_tests_plateau.cpp
TB_TESTS += plateau_tie_order plateau_dead_time plateau_resets plateau_first_last
TB_CORNER_CASES += plateau_tie_order:1
TB_CORNER_CASES_small += plateau_dead_time:1
TB_CORNER_CASES_eta16 += plateau_first_last:1
TB_CORNER_CASES_eta64 += plateau_first_last:1

# The N_ETA corners carry the spy tests
TB_SPY_CORNERS := eta16 eta64
TB_ETA_CORNERS := $(TB_SPY_CORNERS) small
TOP_TESTS += test-top $(addprefix test-corner-,$(TB_CORNERS))
.PHONY: test-top test-corners test-corners-other test-corners-eta

# Rebuild a top when any design or testbench source changes
TB_DEPS := $(wildcard rtl/*.sv rtl/*.svh rtl/*.f rtl/if/*.sv rtl/units/*.sv) \
	$(TB_SRCS) $(TB_HDRS) $(TB_MODEL_SRCS) $(wildcard dv/model/*.h) $(TB_DIR)/tb.mk

# Build one top; every build reads its parameters back from the BUILD register
$(BUILD)/top-%/Vtcj_tb: $(TB_DEPS)
	@test -f rtl/tcj_$*.f || { echo "tb: rtl/tcj_$*.f is missing, the $* top cannot be built"; exit 1; }
	@for source in $(TB_MODEL_SRCS); do \
	  test -f $$source || { echo "tb: $$source is missing, the testbench cannot be built"; exit 1; }; \
	done
	@mkdir -p $(BUILD)/top-$*
	@echo "tb: verilating the $* top (log in $(BUILD)/top-$*/build.log)"
	@$(TB_VERILATOR) $(TB_VFLAGS) -f rtl/tcj_$*.f -Mdir $(BUILD)/top-$*/obj -o Vtcj_tb \
	  $(abspath $(TB_SRCS) $(TB_MODEL_SRCS)) > $(BUILD)/top-$*/build.log 2>&1 || \
	  { tail -n 40 $(BUILD)/top-$*/build.log; echo "tb: the $* top does not build"; exit 1; }
	@cp $(BUILD)/top-$*/obj/Vtcj_tb $@
	@echo "tb: built $@"

# Default build: every directed test, the random regression, latency and dead time
TB_TOP_CASES := $(addsuffix :1,$(TB_TESTS)) $(addprefix random:,$(TB_RANDOM_SEEDS)) \
	$(addprefix random_faults:,$(TB_RANDOM_SEEDS)) $(addprefix plateau_random:,$(TB_RANDOM_SEEDS)) play_dead_time:1

# Start the longest cases first, so that none is left running alone at the end. A
# planted fault's run stops at its first failure, so it keeps the short cases first.
TB_LONG_CASES := play_dead_time:1 dead_time:1 spy_freeze_flags:1 spy_freeze_bunch:1 play_frame_spy_cases:1 \
	spy_resets:1 play_live_lanes:1 play_frame_spy:1 tmr_spy_settings:1 spy_random:1
TB_LONG_CASES += spy_window_freeze_edge:1 spy_frame_playback:1 spy_arm_event_edges:1
TB_LONG_CASES += plateau_dead_time:1
TB_TOP_ORDER = $(if $(TB_STOP_AT_FAIL),$(TB_TOP_CASES), \
	$(filter $(TB_TOP_CASES),$(TB_LONG_CASES)) $(filter-out $(TB_LONG_CASES),$(TB_TOP_CASES)))

test-top: $(BUILD)/top-default/Vtcj_tb
	@bash $(TB_DIR)/run_tests.sh $< $(BUILD)/top-default/logs $(TB_JOBS) $(TB_TOP_ORDER)

# Corner builds: a short regression and the latency on each
test-corners: test-corners-other test-corners-eta
	@echo "every corner passed"

test-corners-other: $(addprefix test-corner-,$(filter-out $(TB_ETA_CORNERS),$(TB_CORNERS)))
	@echo "every corner other than N_ETA passed"

test-corners-eta: $(addprefix test-corner-,$(TB_ETA_CORNERS))
	@echo "the N_ETA corners and the smallest build passed"

test-corner-%: $(BUILD)/top-%/Vtcj_tb
	@echo "=== corner $*"
	@bash $(TB_DIR)/run_tests.sh $< $(BUILD)/top-$*/logs $(TB_JOBS) $(TB_CORNER_CASES) $(TB_CORNER_CASES_$*)
	@echo "=== corner $*: PASS"
