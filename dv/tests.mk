# Top-level tests, included by the Makefile

TB_OUT := $(OUT)/tb
TB_VENV := $(OUT)/venv
TB_PY := $(TB_VENV)/bin/python
TB_SEED ?= 1
TB_JOBS ?= 2

TB_SOURCES := dv/tb/gk_txn_pkg.sv dv/tb/gk_tm_if.sv dv/tb/gk_tb_pkg.sv dv/model/gk_model_pkg.sv \
              dv/tests/gk_tests_pkg.sv dv/tb/tb_top.sv \
              formal/reorder/gk_reorder_order_props.sv formal/reorder/gk_relq_props.sv \
              formal/cells/gk_cells_props.sv formal/sched/gk_vtime_props.sv formal/gk_tm_bind.sv \
              $(wildcard dv/cover/*.sv)
TB_DEPS := $(wildcard dv/tb/*.sv dv/cover/*.sv dv/model/*.sv dv/model/*.svh dv/tests/*.sv dv/tests/*.svh rtl/*/*.sv \
           rtl/*/*.f) include/gk_tm_regs.h
# Read COMMIT_DECISIONS in the bench once the register header declares it
TB_REG_DEFS := $(if $(shell grep -s 'define GK_COMMIT_DECISIONS ' include/gk_tm_regs.h),+define+GK_HAS_COMMIT_DECISIONS)
TB_VFLAGS := $(VFLAGS) --timescale 1ps/1ps +incdir+dv/model +incdir+dv/tests -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
             -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM $(TB_REG_DEFS) --top-module tb_top -o Vtb_top

TB_TESTS := uc1_78 regs drops jumbo backpressure credit_single credit_burst reset_mid reset_first \
            overlong_reserve raise_reserve full_reserve long_short reorder_slow regress uc2_guarantee \
            uc3_share uc4_reorder uc5_reconfig uc5_commit_spacing corner_weight_drop corner_reset_traffic guarantee_full_2 \
            guarantee_full_8
TB_TESTS += guarantee_fit_2 guarantee_fit_8 guarantee_fit_low reorder_burst_release
TB_TESTS += weight_join weight_rejoin
TB_TESTS += admit_alpha irq_credit reg_access peak_bound init_status cap_timing
TB_TESTS += class_priority tick_start
TB_TESTS += weight_raise weight_random16
TB_TESTS += cost_order mac_jumbo_short commit_release
TB_TESTS += guarantee_edge_2 guarantee_edge_8 guarantee_edge_64 guarantee_edge_deep guarantee_y4
TB_TESTS += slice_join timer_drain egress_head egress_head_flow
TB_TESTS += gps_mix8 gps_switch4 gps_light63
TB_TESTS += gps_onoff8 gps_switch4_half gps_light63_open gps_light63_reserved
TB_TESTS += pending_share_idle capped_pending_idle gps_switch_claim
TB_LONG_TESTS := uc1_imix uc1_dup
TB_REDUCED_TESTS := regs drops regress reorder_burst_release admit_alpha irq_credit reg_access peak_bound init_status cap_timing \
                    class_priority tick_start commit_release slice_join timer_drain egress_head \
                    egress_head_flow
# Tests that need 16 slices run at the mid build as well. timer_rearm runs only there, on the
# input of review finding X2, which needs more than the 64 contexts of the small build.
TB_MID_TESTS := weight_random16 timer_rearm
# Weighted-share and pending-slice tests that also run on the eight slices of the small build
TB_SMALL_TESTS := gps_mix8 gps_switch4 gps_onoff8 gps_switch4_half gps_switch_claim \
                  pending_share_idle capped_pending_idle
# Shaper and tier tests at the edges of their settings, at the small and mid builds
TB_SHAPER_TESTS := shaper_deep_burst shaper_peak_commit shaper_commit_all
# Reorder window edges, at the small and mid builds, where the eight contexts fit in the buffer
TB_WINDOW_TESTS := reorder_wrap_positions reorder_ahead_63_65 reorder_dup_late_ends \
                   reorder_timeout_runs reorder_cap_edge
TB_LOOP_TESTS := gen_check loop_traffic loop_corpora loop_reset loop_meter loop_meter_stall
TB_RUN := $(TB_PY) dv/scripts/run_tests.py --out $(TB_OUT) --seed $(TB_SEED) -j $(TB_JOBS)

# Start the longest tests first, so that the suite does not end on one of them. The suite runs
# the same set in either order.
TB_LONGEST := uc5_commit_spacing uc3_share uc2_guarantee backpressure uc5_reconfig uc1_78 \
              guarantee_fit_8 guarantee_full_8 guarantee_fit_2 guarantee_fit_low guarantee_full_2 \
              weight_random16 weight_rejoin weight_join weight_raise guarantee_edge_64 guarantee_edge_8 \
              guarantee_edge_2 guarantee_edge_deep guarantee_y4 gps_mix8 gps_light63 gps_switch4
TB_ORDERED := $(filter $(TB_TESTS),$(TB_LONGEST)) $(filter-out $(TB_LONGEST),$(TB_TESTS))

.PHONY: tb-venv tb-corpora tb-build tb-loop tb-verdict tb-test tb-long tb-regress

# Install scapy for the corpora and the egress check
$(TB_PY):
	python3 -m venv $(TB_VENV)
	$(TB_PY) -m pip install -q scapy

tb-venv: $(TB_PY)

# Regenerate the committed pcap corpora
tb-corpora: $(TB_PY)
	$(TB_PY) dv/scripts/gen_corpora.py

# Loopback bench: the agents against each other, no design. The formal checkers bind only into
# gk_tm and import the unit packages, so they are left out of this build.
TB_LOOP_SOURCES := $(filter-out formal/%,$(TB_SOURCES))

$(TB_OUT)/loop/Vtb_top: $(TB_DEPS)
	@mkdir -p $(TB_OUT)/loop
	$(VERILATOR) $(TB_VFLAGS) +define+GK_LOOPBACK -F rtl/common/common.f $(TB_LOOP_SOURCES) \
	  dv/tb/gk_tb_loopback.sv -Mdir $(TB_OUT)/loop >$(TB_OUT)/loop/build.log 2>&1 \
	  || { tail -40 $(TB_OUT)/loop/build.log; exit 1; }

# Design bench at each build
$(TB_OUT)/%/Vtb_top: $(TB_DEPS)
	@mkdir -p $(TB_OUT)/$*
	$(VERILATOR) $(TB_VFLAGS) $(BUILD_DEFS_$*) -F rtl/top/tm.f $(TB_SOURCES) \
	  -Mdir $(TB_OUT)/$* >$(TB_OUT)/$*/build.log 2>&1 \
	  || { tail -40 $(TB_OUT)/$*/build.log; exit 1; }

tb-build: $(TB_OUT)/$(BUILD)/Vtb_top

# Check the bench on its own: corpus and generator drop reasons against the model's parser, traffic,
# corpora and resets through the stand-in, and the egress meter with and without stalls
tb-loop: $(TB_PY) $(TB_OUT)/loop/Vtb_top
	$(TB_RUN) $(addprefix loop:,$(TB_LOOP_TESTS))

# Verdict rule of the known-issues list, on crafted logs of a stand-in simulator. A listed test
# passes the suite only when its sole misses are the figure checks its entry names.
TB_VERDICT := $(TB_PY) dv/scripts/run_tests.py --out $(TB_OUT) --known dv/tests/cases/verdict/known_issues.txt
TB_VERDICT_FAILS := scoreboard_error unnamed_miss assertion

tb-verdict: $(TB_PY)
	@mkdir -p $(TB_OUT)/verdict
	@ln -sf $(abspath dv/tests/cases/verdict/simulator.sh) $(TB_OUT)/verdict/Vtb_top
	$(TB_VERDICT) verdict:named_miss
	@for test in $(TB_VERDICT_FAILS); do \
	  echo "tb-verdict: $$test must fail the suite"; \
	  if $(TB_VERDICT) verdict:$$test; then echo "tb-verdict: FAIL, $$test passed"; exit 1; fi; \
	done
	@echo "tb-verdict: a listed test passes only on the misses its entry names"

# Full suite at the default build and the short regression at the reduced builds
tb-test: tb-verdict $(TB_PY) $(TB_OUT)/default/Vtb_top $(TB_OUT)/small/Vtb_top $(TB_OUT)/mid/Vtb_top
	$(TB_RUN) $(addprefix default:,$(TB_ORDERED)) \
	  $(addprefix small:,$(TB_REDUCED_TESTS) $(TB_SMALL_TESTS) $(TB_SHAPER_TESTS) $(TB_WINDOW_TESTS)) \
	  $(addprefix mid:,$(TB_REDUCED_TESTS) $(TB_MID_TESTS) $(TB_SHAPER_TESTS) $(TB_WINDOW_TESTS))

# Line-rate runs of 100,000 packets of 78 to 1,518 bytes, too long for the CI test target
tb-long: $(TB_PY) $(TB_OUT)/default/Vtb_top
	$(TB_RUN) $(addprefix default:,$(TB_LONG_TESTS))

tb-regress: $(TB_PY) $(TB_OUT)/default/Vtb_top $(TB_OUT)/small/Vtb_top $(TB_OUT)/mid/Vtb_top
	$(TB_RUN) default:regress small:regress mid:regress

# One test at $(BUILD), for example make tb-uc1_78 BUILD=default
tb-%: $(TB_PY) $(TB_OUT)/$(BUILD)/Vtb_top
	$(TB_RUN) $(BUILD):$*
