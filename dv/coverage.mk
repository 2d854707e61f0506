# Line and branch coverage, included by the Makefile

COV_OUT := $(OUT)/coverage
COV_JOBS ?= 4
COV_SEED ?= 1
COV_TARGET ?= 90

# Unit benches and the top bench both run at the small build, since the top bench at the
# default build takes over 25 minutes to compile with coverage.
# The model bench is left out because it instantiates no RTL.
COV_UNITS = $(filter-out model,$(UNITS))
COV_TESTS = $(filter-out $(COV_SKIP_TESTS),$(TB_ORDERED))

# Top tests left out at the small build (8 slices, 64 contexts), each for its stated reason.
# uc2_guarantee writes slices 8 to 23, and the guarantee_full and guarantee_fit tests (one test
# class) flood slices 16 to 31, beyond the small build, where those register writes fail.
# uc4_reorder sends on contexts 100 to 107, beyond the 64 contexts, and no packet of those flows
# is delivered. weight_random16 needs 16 slices, and gps_light63, gps_light63_open,
# gps_light63_reserved and guarantee_edge_64 need 64, and each stops at once at the small build.
# The data of a failing test is never merged, so running them would only cost time.
COV_SKIP_TESTS ?= uc2_guarantee guarantee_full_2 guarantee_full_8 guarantee_fit_2 guarantee_fit_8 \
                  guarantee_fit_low uc4_reorder weight_random16 gps_light63 gps_light63_open \
                  gps_light63_reserved guarantee_edge_64
COV_BUILD ?= small
COV_DEFS := $(BUILD_DEFS_$(COV_BUILD))
COV_TOP_JOBS ?= 4

# Cover points bound into each unit bench; the top benches get every file through TB_SOURCES
COV_POINTS := $(wildcard dv/cover/*.sv)
COV_POINTS_top := $(COV_POINTS)
$(foreach unit,$(COV_UNITS),$(eval COV_POINTS_$(unit) ?= $(wildcard dv/cover/gk_cover_$(unit).sv)))

# Compile the slow C++ (constructors and the coverage table) at -O0, because gcc spends
# most of the build on the one function that registers every coverage point
COV_CFLAGS := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
COV_VFLAGS := --coverage-line --coverage-user $(abspath dv/coverage/cover.vlt) $(COV_CFLAGS)
COV_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(COV_SEED)
COV_RTL := $(wildcard rtl/*/*.sv rtl/*/*.svh rtl/*/*.f) dv/coverage/cover.vlt
COV_TB := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/model/*.sv dv/model/*.svh dv/tests/*.sv dv/tests/*.svh)

.PHONY: coverage cov-build cov-run cov-report

# A figure below the target or a cover point never hit fails the rule.
# Builds and runs share one make, so that unit benches build and run while the top bench,
# the longest build, compiles. The top tests are listed longest first.
# Under a parent make -j the runs take their slots from the parent's job server, so that
# coverage shares the machine with the other checks of one make. Alone it runs $(COV_JOBS) jobs.
COV_PARALLEL = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j $(COV_JOBS))

coverage:
	@[ -n "$(COV_TESTS)" ] || { echo "coverage: no top tests, dv/tests.mk must be included first"; exit 1; }
	@echo "coverage: build and run $(words $(COV_UNITS)) unit benches and $(words $(COV_TESTS)) top tests at $(COV_BUILD)"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(COV_PARALLEL) cov-run; runs=$$?; \
	$(MAKE) --no-print-directory cov-report; report=$$?; \
	echo "coverage: done in $$(( $$(date +%s) - start )) s"; \
	if [ $$runs -ne 0 ]; then echo "coverage: FAIL, a bench did not build, crashed or wrote no data"; exit 1; fi; \
	exit $$report

cov-build: $(COV_OUT)/top/Vtb_top $(patsubst %,$(COV_OUT)/unit/%/Vtb,$(COV_UNITS))

cov-run: $(patsubst %,$(COV_OUT)/top/%.dat,$(COV_TESTS)) \
         $(patsubst %,$(COV_OUT)/unit/%/coverage.dat,$(COV_UNITS))

# Merge and report, reading only the data of benches and tests that passed
cov-report:
	@rm -f $(COV_OUT)/merged.dat
	@set -e; dats=""; \
	for unit in $(COV_UNITS); do \
	  if [ -f $(COV_OUT)/unit/$$unit/passed ]; then dats="$$dats $(COV_OUT)/unit/$$unit/coverage.dat"; \
	  elif [ -f $(COV_OUT)/unit/$$unit/coverage.dat ]; then \
	    echo "coverage: unit-$$unit failed its checks, its data is not merged"; \
	  else echo "coverage: unit-$$unit has no data"; fi; \
	done; \
	for test in $(COV_TESTS); do \
	  if [ -f $(COV_OUT)/top/$$test.passed ]; then dats="$$dats $(COV_OUT)/top/$$test.dat"; \
	  elif [ -f $(COV_OUT)/top/$$test.dat ]; then \
	    echo "coverage: tb-$$test failed its checks, its data is not merged"; \
	  else echo "coverage: tb-$$test has no data"; fi; \
	done; \
	[ -n "$$dats" ] || { echo "coverage: no passing run to merge"; exit 1; }; \
	echo "coverage: merge $$(echo $$dats | wc -w) data files"; \
	verilator_coverage --write $(COV_OUT)/merged.dat $$dats >$(COV_OUT)/merge.log 2>&1 \
	  || { cat $(COV_OUT)/merge.log; exit 1; }
	@python3 dv/coverage/report.py --target $(COV_TARGET) --exclude dv/coverage/exclusions.txt \
	  --uncovered $(COV_OUT)/uncovered.txt $(COV_OUT)/merged.dat

# Build a unit bench from its own folder, as the unit-% rule does.
# MAKEFLAGS is cleared so that Verilator's own make runs outside this make's job server, where
# it would otherwise hold the slots that the runs need.
# The binary is stamped after each build because Verilator leaves it untouched when
# nothing changed, which would otherwise rebuild it on every run.
$(COV_OUT)/unit/%/Vtb: $(COV_RTL) dv/unit/%/tb.f
	@mkdir -p $(@D)
	@echo "coverage: build unit-$*"
	@cd dv/unit/$* && MAKEFLAGS= $(VERILATOR) $(subst -CFLAGS -O1,,$(VFLAGS)) -j 1 $(COV_VFLAGS) $(COV_DEFS) \
	  -F tb.f $(abspath $(COV_POINTS_$*)) --top-module tb_$* -Mdir $(abspath $(@D)) -o Vtb \
	  >$(abspath $(@D))/build.log 2>&1 \
	  || { tail -40 $(abspath $(@D))/build.log; exit 1; }
	@touch $@

$(foreach unit,$(COV_UNITS),$(eval $(COV_OUT)/unit/$(unit)/Vtb: $(wildcard dv/unit/$(unit)/*.sv) \
  $(COV_POINTS_$(unit))))

# Run a unit bench; a crash or a missing data file fails, a failed check only keeps the data out
$(COV_OUT)/unit/%/coverage.dat: $(COV_OUT)/unit/%/Vtb
	@rm -f $@ $(@D)/passed
	@$< $(COV_RUN_FLAGS) +verilator+coverage+file+$@ >$(@D)/run.log 2>&1 \
	  || { rm -f $@; tail -20 $(@D)/run.log; echo "coverage: unit-$* crashed"; exit 1; }
	@test -s $@ || { echo "coverage: unit-$* wrote no data"; exit 1; }
	@result=$$(grep -E "[0-9]+ passed, [0-9]+ failed" $(@D)/run.log | tail -1); \
	if [ -z "$$result" ]; then echo "coverage: unit-$* ended without a result line"; rm -f $@; exit 1; fi; \
	if echo "$$result" | grep -q " 0 failed"; then touch $(@D)/passed; fi; \
	echo "coverage: unit-$* $$result"

$(COV_OUT)/top/Vtb_top: $(COV_RTL) $(COV_TB) $(COV_POINTS)
	@mkdir -p $(@D)
	@echo "coverage: build the top bench at $(COV_BUILD)"
	@$(VERILATOR) $(subst -CFLAGS -O1,,$(TB_VFLAGS)) -j $(COV_TOP_JOBS) $(COV_VFLAGS) $(COV_DEFS) \
	  -F rtl/top/tm.f $(TB_SOURCES) -Mdir $(@D) \
	  >$(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }
	@touch $@

# Run one top test from the repository root, where the bench finds its corpora
$(COV_OUT)/top/%.dat: $(COV_OUT)/top/Vtb_top
	@rm -f $@ $(@D)/$*.passed
	@start=$$(date +%s); \
	$< $(COV_RUN_FLAGS) +TEST=$* +CASES=dv/tests/cases +verilator+coverage+file+$@ >$(@D)/$*.log 2>&1 \
	  || { rm -f $@; tail -20 $(@D)/$*.log; echo "coverage: tb-$* crashed"; exit 1; }; \
	test -s $@ || { echo "coverage: tb-$* wrote no data"; exit 1; }; \
	result=$$(grep -E "^TEST $* (PASSED|FAILED)" $(@D)/$*.log | tail -1); \
	if [ -z "$$result" ]; then echo "coverage: tb-$* ended without a result line"; rm -f $@; exit 1; fi; \
	if [ "$$result" = "TEST $* PASSED" ]; then touch $(@D)/$*.passed; fi; \
	echo "coverage: tb-$* $${result#TEST $* } in $$(( $$(date +%s) - start )) s"
