# top-level testbench and its test list

TB_SV := dv/tb/sfh_dpi_pkg.sv dv/tb/sfh_tb_pkg.sv dv/tb/sfh_tb_scoreboard.sv dv/tb/sfh_tb_agent.sv dv/tb/sfh_tb.sv
TB_INC := $(wildcard dv/tb/*.svh)
TB_CHECKERS := $(wildcard dv/checkers/*.sv)
TB_C := $(filter-out dv/c/sfh_model_selftest.c,$(wildcard dv/c/*.c))
TB_CC := gcc -std=c11 -O2 -Wall -Wextra
VERILATOR_ROOT_DIR = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
NPROC := $(shell nproc 2>/dev/null || echo 2)
TB_BUILD_JOBS ?= $(NPROC)
TOP_JOBS ?= $(NPROC)

# The model's evaluation code is compiled at -O1 and its construction and settle code, which runs
# once, at -O0. Verilator's default of -Os compiles the generated code four times slower.
TB_OPT_VFLAGS := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# make coverage builds the testbenches again with the coverage flags
TB_COV_VFLAGS ?=

# Verilator would otherwise concatenate the generated files into a few compile units, one of which
# takes most of an hour alone, so every file is compiled on its own.
TB_VFLAGS = --binary --timing --assert -j $(TB_BUILD_JOBS) --output-groups 0 $(TB_OPT_VFLAGS) $(TB_COV_VFLAGS) \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  --top-module sfh_tb -LDFLAGS -lm -Idv/tb

# name and fixed seed of every top-level test
TOP_TESTS := \
  dr15_row_layout:1 \
  smoke:11 \
  random_a:12 \
  latency:13 \
  gap_fill:14 \
  replay_live:15 \
  half_dup:16 \
  bad_fcs_cut:17 \
  bad_length_cut:28 \
  bad_fcs_single:29 \
  dr01_postgap_bad_fcs:18 \
  dr02_reverse_fill:19 \
  dr06_bad_locator:20 \
  dr08_walk_live:21 \
  fill_commit_latency:22 \
  replay_rate:23 \
  reset_mid:24 \
  agent_random:25 \
  late_fill:26 \
  snapshot_restore:27 \
  lineb_loss:30 \
  lineb_lag_sweep:31 \
  multi_gap:32 \
  timeout_retry:33 \
  overflow_two_gaps:34 \
  session_reset_in_gap:35 \
  session_change_no_gap:36 \
  fifth_gap_dropped:37 \
  dr07_corrupt_sequence:38 \
  walk_then_new_gap:39

# recovery tests: snapshots, stale symbols and the builds without speculation or line B
TOP_TESTS_RECOVERY := \
  dr05_snapshot_after_live:40 \
  dr10_restore_in_gap:41 \
  retrans_mid_snapshot:42 \
  snapshot_before_loss:43 \
  fill_below_snapshot:44 \
  give_up_cleanly:45 \
  dr30_restore_near_window:46 \
  dr30_ignored_snapshot_hold:49 \
  dr30_restore_behind_stall:80 \
  dr30_restore_reach:80 \
  dr28_walk_window:47 \
  dr28_walk_window_long:47 \
  noop_frame_bad_fcs:50

# load tests: busy symbols, long chains, FIFO holds and request scheduling
TOP_TESTS_LOAD := \
  random_skew:40 \
  replay_rate_one_chain:41 \
  busy_symbol_walk:42 \
  bwait_hold_min_frames:43 \
  split_gap_lower_silent:44 \
  pending_hedge_load:45 \
  lineb_fill_behind_close:46 \
  lineb_fill_close_short_lag:48

# operation tests: corruption campaign, table loading, statistics, resets and backpressure
TOP_TESTS_OPERATION := \
  corruption_campaign:40 \
  undo_after_scan_pop:41 \
  locators_under_traffic:42 \
  reset_first_cycle:43 \
  backpressure_replay:44 \
  apb_in_reset:46 \
  tick_wrap:47

# speculation tests: drains with table writes, walk closes, far snapshots, walk-finish bound
TOP_TESTS_SPC := \
  spc_table_write_drain:50 \
  spc_hold_during_close:51 \
  spc_snapshot_far_ahead:52 \
  walk_close_latency:53 \
  walk_finish_after_stall:54 \
  dr29_restore_in_close:55

# review rows: the last sequence number, latency after a hold, a full locator table
TOP_TESTS_REVIEW := \
  dr42_snapshot_last_number:60 \
  bwait_hold_latency:61 \
  locator_full_load:62

# tests written for planted faults that outlived the suite
TOP_TESTS_MUTANTS := \
  hedge_waits_verdict:70

# coverage tests: every register, gap phases with several gaps open, the life limit, record stalls
# and FIFO overflow
TOP_TESTS_COVER := \
  cover_register_map:70 \
  cover_gaps_retried_lost:71 \
  cover_life_limit:72 \
  cover_record_stall:73 \
  cover_fifo_overflow:74

# hedge gate: pending decisions, values after restores, flips and scans, start-up state
TOP_TESTS_GATE := \
  hedge_restore_voided:80 \
  hedge_fill_at_commit:2 \
  hedge_flip_after_scan:82 \
  init_stale_after_sweep:83

# gap table and arbiter: out-of-order fills, session start, window limit, request sink, counters
TOP_TESTS_GAPS := \
  fill_out_of_order:1 \
  session_start_high:81 \
  window_trigger_frame:82 \
  window_near_top:83 \
  gap_sink_never_ready:84 \
  unknown_in_bad_cut:85 \
  fill_straddle_delivered:1 \
  fill_straddle_lineb:1 \
  window_jump_no_gap:86 \
  window_gap_past_oldest:87 \
  window_fill_in_flight:88

# window limit: a frame past the window decided while what lies ahead is on its way to sfh_spc
TOP_TESTS_WINDOW := \
  window_fill_on_lineb:89 \
  window_frame_on_lineb:90 \
  window_fill_records_held:91 \
  window_fill_records_slow:92 \
  window_lost_ahead:93 \
  window_restore_ahead:94 \
  window_ignored_snapshot_ahead:95

# split gaps: the middle of one gap filled while other gaps are open below and above it
TOP_TESTS_SPLIT := \
  split_gap_below_open_gaps:96 \
  split_gap_between_open_gaps:97

# a message ending on the last lane of a beat, snapshots older than the first frame after a reset
TOP_TESTS_EDGES := \
  message_end_last_lane:96 \
  snapshot_before_first_frame:97

# window hold of a restore in the band below expected, with a fill right behind it
TOP_TESTS_RESTORE_HOLD := \
  window_snapshot_band:98 \
  window_snapshot_band_real:98

# gap expiry: a gap past the window leaving B-wait while a walk or the scan holds the base, needs line B
TOP_TESTS_EXPIRY := \
  window_gap_under_walk:99

# gap expiry with a lost gap longer than a request count can carry, default build only
TOP_TESTS_EXPIRY_LONG := \
  window_long_gap_under_walk:100

TOP_TESTS_default := $(TOP_TESTS) $(TOP_TESTS_RECOVERY) $(TOP_TESTS_LOAD) $(TOP_TESTS_OPERATION) \
  $(TOP_TESTS_SPC) $(TOP_TESTS_REVIEW) $(TOP_TESTS_MUTANTS) $(TOP_TESTS_COVER) $(TOP_TESTS_GATE) \
  $(TOP_TESTS_GAPS) $(TOP_TESTS_WINDOW) $(TOP_TESTS_SPLIT) $(TOP_TESTS_EDGES) $(TOP_TESTS_RESTORE_HOLD) \
  $(TOP_TESTS_EXPIRY) $(TOP_TESTS_EXPIRY_LONG)

# tests of the gate and gap lists that also run without speculation
TOP_TESTS_GATE_no_spec := \
  init_stale_after_sweep:83

TOP_TESTS_GAPS_no_spec := $(TOP_TESTS_GAPS) \
  $(filter-out window_fill_on_lineb:% window_frame_on_lineb:% window_fill_records_held:%,$(TOP_TESTS_WINDOW))

# tests of the gate and gap lists that also run on the single-line build
TOP_TESTS_GATE_no_lineb := \
  init_stale_after_sweep:83

TOP_TESTS_GAPS_no_lineb := $(filter-out unknown_in_bad_cut:% fill_straddle_lineb:%,$(TOP_TESTS_GAPS)) \
  $(filter-out window_fill_on_lineb:% window_frame_on_lineb:%,$(TOP_TESTS_WINDOW))

# without speculation: every test that needs no SPECULATIVE, REPLAY or SYM_COMMIT record, same seeds
TOP_TESTS_no_spec := \
  dr15_row_layout:1 \
  smoke:11 \
  random_a:12 \
  latency:13 \
  half_dup:16 \
  bad_fcs_cut:17 \
  bad_length_cut:28 \
  bad_fcs_single:29 \
  dr01_postgap_bad_fcs:18 \
  reset_mid:24 \
  agent_random:25 \
  late_fill:26 \
  snapshot_restore:27 \
  lineb_loss:30 \
  lineb_lag_sweep:31 \
  multi_gap:32 \
  timeout_retry:33 \
  overflow_two_gaps:34 \
  session_reset_in_gap:35 \
  session_change_no_gap:36 \
  fifth_gap_dropped:37 \
  dr07_corrupt_sequence:38 \
  dr05_snapshot_after_live:40 \
  retrans_mid_snapshot:42 \
  snapshot_before_loss:43 \
  fill_below_snapshot:44 \
  give_up_cleanly:45 \
  noop_frame_bad_fcs:50 \
  corruption_campaign:40 \
  undo_after_scan_pop:41 \
  locators_under_traffic:42 \
  reset_first_cycle:43 \
  apb_in_reset:46 \
  tick_wrap:47 \
  $(TOP_TESTS_GATE_no_spec) \
  $(TOP_TESTS_GAPS_no_spec) \
  $(TOP_TESTS_SPLIT) \
  $(TOP_TESTS_EDGES) \
  $(TOP_TESTS_RESTORE_HOLD) \
  $(TOP_TESTS_EXPIRY)

# single line: tests on line A and the recovery stream only
TOP_TESTS_no_lineb := \
  dr15_row_layout:1 \
  smoke:11 \
  random_a:12 \
  latency:13 \
  gap_fill:14 \
  replay_live:15 \
  half_dup:16 \
  dr01_postgap_bad_fcs:18 \
  dr02_reverse_fill:19 \
  dr06_bad_locator:20 \
  dr08_walk_live:21 \
  fill_commit_latency:22 \
  replay_rate:23 \
  late_fill:26 \
  snapshot_restore:27 \
  multi_gap:32 \
  timeout_retry:33 \
  overflow_two_gaps:34 \
  fifth_gap_dropped:37 \
  dr05_snapshot_after_live:40 \
  dr10_restore_in_gap:41 \
  retrans_mid_snapshot:42 \
  snapshot_before_loss:43 \
  fill_below_snapshot:44 \
  noop_frame_bad_fcs:50 \
  undo_after_scan_pop:41 \
  locators_under_traffic:42 \
  backpressure_replay:44 \
  apb_in_reset:46 \
  tick_wrap:47 \
  $(TOP_TESTS_SPC) \
  $(TOP_TESTS_GATE_no_lineb) \
  $(TOP_TESTS_GAPS_no_lineb) \
  $(TOP_TESTS_SPLIT) \
  $(TOP_TESTS_EDGES) \
  $(TOP_TESTS_RESTORE_HOLD)

# builds with a top-level run, each with its own testbench binary
TOP_BUILDS := default no_spec no_lineb

# a guard against a hung simulator only, since the cycle watchdog ends every test; tests share the cores
TOP_TIME_LIMIT := 600

.PHONY: test-top tb-build $(addprefix tb-build-,$(BUILDS)) $(addprefix test-top-,$(BUILDS))

# one testbench per build, C objects included
define TB_RULES
$(1)_TB_DIR := build/tb/$(1)
$(1)_TB_BIN := build/tb/$(1)/Vsfh_tb
$(1)_TB_OBJS := $$(patsubst dv/c/%.c,build/tb/$(1)/c/%.o,$$(TB_C))

build/tb/$(1)/c/%.o: dv/c/%.c $$(wildcard dv/c/*.h)
	@mkdir -p $$(dir $$@)
	$$(TB_CC) -I$$(VERILATOR_ROOT_DIR)/include/vltstd -Idv/c -c $$< -o $$@

$$($(1)_TB_BIN): $$(RTL_SRCS) $$(TB_SV) $$(TB_INC) $$(TB_CHECKERS) $$($(1)_TB_OBJS) rtl/include/sfh_params.vh rtl/include/sfh_regs.vh
	@mkdir -p build/tb/$(1)
	$$(VERILATOR) $$(TB_VFLAGS) $$(DEFS_$(1)) --Mdir build/tb/$(1)/obj -o ../Vsfh_tb \
	  $$(RTL_FLAGS) $$(TB_CHECKERS) $$(TB_SV) $$(abspath $$($(1)_TB_OBJS))

tb-build-$(1): $$($(1)_TB_BIN)

test-top-$(1):
	@mkdir -p build/tb/$(1)
	@$$(MAKE) --no-print-directory tb-build-$(1) >build/tb/$(1)/build.log 2>&1 || \
	  { rm -f $$($(1)_TB_BIN); tail -n 20 build/tb/$(1)/build.log; echo "testbench build $(1) failed"; }
	@SFH_COV_DIR=$(if $(TB_COV_VFLAGS),build/tb/$(1)/cov) dv/tb/run_top.sh $$($(1)_TB_BIN) \
	  dv/tests/known_failures.txt '$(if $(filter default,$(1)),,$(1)/)' \
	  build/tb/$(1)/logs $$(TOP_TIME_LIMIT) $$(TOP_JOBS) $$(TOP_TESTS_$(1))
endef

$(foreach b,$(BUILDS),$(eval $(call TB_RULES,$(b))))

tb-build: tb-build-default

# The testbenches build side by side, then each build's tests run in parallel. Under a calling
# make's -j the builds take their compile jobs from its job slots, so no -j is forced here.
TB_BUILD_SLOTS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(TB_BUILD_JOBS))

test-top:
	@$(MAKE) --no-print-directory -k $(TB_BUILD_SLOTS) $(addprefix tb-build-,$(TOP_BUILDS)) \
	  TB_BUILD_JOBS=$(TB_BUILD_JOBS) >/dev/null 2>&1 || true
	@status=0; for b in $(TOP_BUILDS); do \
	  $(MAKE) --no-print-directory test-top-$$b || status=1; done; \
	  $(if $(filter no_spec,$(TOP_BUILDS)),$(MAKE) --no-print-directory test-top-equiv || status=1;) exit $$status

# The build without speculation must commit exactly what the default build commits on the same
# stimulus. Every test listed for both builds with the same seed is compared, and a missing record
# file fails. A listed known failure is keyed equiv/NAME.
TOP_EQUIV := $(filter $(TOP_TESTS_default),$(TOP_TESTS_no_spec))

.PHONY: test-top-equiv
test-top-equiv:
	@passed=0; failed=0; unlisted=0; for entry in $(TOP_EQUIV); do t=$${entry%%:*}; \
	  a=build/tb/default/logs/$$t.committed; b=build/tb/no_spec/logs/$$t.committed; \
	  if ! tail -n 1 $$a 2>/dev/null | grep -q "^end of run" || ! tail -n 1 $$b 2>/dev/null | grep -q "^end of run"; then \
	    line="FAIL equiv/$$t: committed records missing or cut short"; \
	  elif ! cmp -s $$a $$b; then line="FAIL equiv/$$t: committed records differ from line $$(cmp $$a $$b | sed 's/.* line //')"; \
	  else line="PASS equiv/$$t"; fi; \
	  if [ "$${line%% *}" = PASS ]; then passed=$$((passed + 1)); echo "$$line"; \
	  else failed=$$((failed + 1)); \
	    if grep -qE "^equiv/$$t( |\$$)" dv/tests/known_failures.txt; then echo "$$line (known failure)"; \
	    else unlisted=$$((unlisted + 1)); echo "$$line"; fi; fi; done; \
	  echo "$$passed equal, $$failed differ or missing"; [ $$unlisted -eq 0 ]
