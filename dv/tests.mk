# top-level testbench and its test list

TB_DIR := build/tb/default
TB_BIN := $(TB_DIR)/Vsfh_tb
TB_SV := dv/tb/sfh_dpi_pkg.sv dv/tb/sfh_tb_pkg.sv dv/tb/sfh_tb_scoreboard.sv dv/tb/sfh_tb_agent.sv dv/tb/sfh_tb.sv
TB_CHECKERS := $(wildcard dv/checkers/*.sv)
TB_C := $(filter-out dv/c/sfh_model_selftest.c,$(wildcard dv/c/*.c))
TB_C_OBJS := $(patsubst dv/c/%.c,$(TB_DIR)/c/%.o,$(TB_C))
TB_CC := gcc -std=c11 -O2 -Wall -Wextra
VERILATOR_ROOT_DIR = $(shell $(VERILATOR) --getenv VERILATOR_ROOT)

TB_VFLAGS := --binary --timing --assert -j 2 \
  --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  --top-module sfh_tb -LDFLAGS -lm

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

TOP_TIME_LIMIT := 120

.PHONY: test-top tb-build

$(TB_DIR)/c/%.o: dv/c/%.c $(wildcard dv/c/*.h)
	@mkdir -p $(dir $@)
	$(TB_CC) -I$(VERILATOR_ROOT_DIR)/include/vltstd -Idv/c -c $< -o $@

$(TB_BIN): $(RTL_SRCS) $(TB_SV) $(TB_CHECKERS) $(TB_C_OBJS) rtl/include/sfh_params.vh rtl/include/sfh_regs.vh
	@mkdir -p $(TB_DIR)
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(TB_DIR)/obj -o ../Vsfh_tb \
	  $(RTL_FLAGS) $(TB_CHECKERS) $(TB_SV) $(abspath $(TB_C_OBJS))

tb-build: $(TB_BIN)

test-top:
	@mkdir -p $(TB_DIR)
	@$(MAKE) --no-print-directory tb-build >$(TB_DIR)/build.log 2>&1 || \
	  { rm -f $(TB_BIN); tail -n 20 $(TB_DIR)/build.log; echo "testbench build failed"; }
	@dv/tb/run_top.sh $(TB_BIN) dv/tests/known_failures.txt $(TB_DIR)/logs $(TOP_TIME_LIMIT) $(TOP_TESTS)
