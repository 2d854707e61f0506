# Formal proofs and their properties in simulation
FORMAL_OUT = $(abspath $(OUT))/formal
# The induction of the reorder decision order runs past the CI budget, so it has its own target
FORMAL_LONG_SBY = formal/reorder/gk_reorder_job.sby
FORMAL_SBY = $(filter-out $(FORMAL_LONG_SBY),$(sort $(wildcard formal/*/*.sby)))
FORMAL_SIM_DEFS = $(BUILD_DEFS_small)

.PHONY: formal formal-proofs formal-sim formal-long $(FORMAL_PROOFS) $(FORMAL_LONG_PROOFS)

formal: formal-proofs formal-sim

# Run every proof, side by side under make -j, and fail on a failed, undecided or broken one.
# The longest proofs are listed first so that they start first.
FORMAL_LONGEST := reorder gk_cells gk_bufmgr
FORMAL_NAMES = $(notdir $(FORMAL_SBY:.sby=))
FORMAL_PROOFS = $(addprefix formal-proof-,$(filter $(FORMAL_NAMES),$(FORMAL_LONGEST)) \
                  $(filter-out $(FORMAL_LONGEST),$(FORMAL_NAMES)))

formal-proofs: $(FORMAL_PROOFS)
	@test -n "$(FORMAL_SBY)" || { echo "formal: no .sby files found"; exit 1; }
	@echo "formal: all $(words $(FORMAL_SBY)) proofs passed"

# Run the proofs kept out of CI
FORMAL_LONG_PROOFS = $(addprefix formal-proof-,$(notdir $(FORMAL_LONG_SBY:.sby=)))

formal-long: $(FORMAL_LONG_PROOFS)
	@echo "formal-long: all $(words $(FORMAL_LONG_SBY)) proofs passed"

$(FORMAL_PROOFS) $(FORMAL_LONG_PROOFS): formal-proof-%:
	@set -e; sby_file=$(filter %/$*.sby,$(FORMAL_SBY) $(FORMAL_LONG_SBY)); \
	unit=$$(basename $$(dirname $$sby_file)); \
	mkdir -p $(FORMAL_OUT)/$$unit; \
	echo "formal: $$sby_file"; start=$$(date +%s); \
	if (cd $$(dirname $$sby_file) && sby -f -j 2 --prefix $(FORMAL_OUT)/$$unit/$* $*.sby \
	    >$(FORMAL_OUT)/$$unit/$*.log 2>&1); then \
	  grep -E "DONE \(" $(FORMAL_OUT)/$$unit/$*.log | sed 's/^/formal:   /'; \
	  echo "formal: $$sby_file passed in $$(( $$(date +%s) - start )) s"; \
	else \
	  grep -E "DONE \(|Assert failed|Unreached cover|ERROR" $(FORMAL_OUT)/$$unit/$*.log \
	    | sed 's/^/formal:   /'; \
	  echo "formal: $$sby_file FAILED, see $(FORMAL_OUT)/$$unit/$*.log"; exit 1; \
	fi

# Bind the buffer manager checks into its unit testbench at the small build
FORMAL_SIM_DIR = $(FORMAL_OUT)/sim/bufmgr

formal-sim:
	@mkdir -p $(FORMAL_SIM_DIR)
	@echo "formal-sim: build bufmgr checks"
	@cd dv/unit/bufmgr && $(VERILATOR) $(VFLAGS) $(FORMAL_SIM_DEFS) -F tb.f \
	  $(abspath formal/bufmgr/gk_bufmgr_props.sv) $(abspath formal/bufmgr/gk_bufmgr_bind.sv) \
	  --top-module tb_bufmgr -Mdir $(FORMAL_SIM_DIR) -o Vtb >$(FORMAL_SIM_DIR)/build.log 2>&1 \
	  || { tail -40 $(FORMAL_SIM_DIR)/build.log; exit 1; }
	@grep -q "u_dut__DOT__u_props" $(FORMAL_SIM_DIR)/Vtb*.h \
	  || { echo "formal-sim: checks not bound"; exit 1; }
	@set -o pipefail; $(FORMAL_SIM_DIR)/Vtb $(RUN_FLAGS) +verilator+seed+1 | tee $(FORMAL_SIM_DIR)/run.log
	@grep -E "[0-9]+ passed, [0-9]+ failed" $(FORMAL_SIM_DIR)/run.log | tail -1 | grep -q " 0 failed"

# Rebuild the top-level testbench when a bound checker changes
$(addprefix $(TB_OUT)/,$(addsuffix /Vtb_top,$(BUILDS))): $(filter formal/%,$(TB_SOURCES))
