# Gate-level checks of the layout netlist, included by syn/syn.mk

GATE_BUILD ?= small
GATE_TEST ?= regress
GATE_NETLIST ?= $(SYN_WORK)/results/asap7/gk_tm_$(GATE_BUILD)/pnr/6_final.v
# Leave out the proof and cover binds, because they reach into unit instances that a flat
# netlist does not have.
GATE_TB_SOURCES = $(filter-out formal/% dv/cover/%,$(TB_SOURCES))
GATE_OUT = $(abspath $(or $(OUT),build))/gate
GATE_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LOGIC_CELLS = $(filter-out %SEQ_RVT_TT_220101.v,$(wildcard $(GATE_CELLS)/*RVT*.v))
GATE_DEFS = $(BUILD_DEFS_$(GATE_BUILD))

.PHONY: gate gate-test gate-reset gate-netlist

gate: gate-test gate-reset

gate-netlist:
	@test -s $(GATE_NETLIST) || { echo "gate: FAIL no netlist at $(GATE_NETLIST), run make pnr"; exit 1; }

# One top-level test on the netlist in Verilator. The PDK's flip-flop models use UDP tables,
# which Verilator does not run, so the flow's dff.v and models of the reset flip-flop and the
# true-output flip-flop stand in.
gate-test: gate-netlist $(TB_PY)
	@mkdir -p $(GATE_OUT)/tb/$(GATE_BUILD)
	@echo "gate-test: building the $(GATE_BUILD) bench on $(GATE_NETLIST)"
	@$(VERILATOR) $(TB_VFLAGS) -Wno-lint -Wno-style -Wno-SPECIFYIGN $(GATE_DEFS) \
	  rtl/common/gk_pkg.sv -F dv/macros/macros.f $(GATE_LOGIC_CELLS) $(GATE_CELLS)/dff.v \
	  $(GATE_CELLS)/empty.v dv/gate/gk_gate_dffasr.sv dv/gate/gk_gate_dffhq.sv $(GATE_NETLIST) \
	  $(GATE_TB_SOURCES) \
	  -Mdir $(GATE_OUT)/tb/$(GATE_BUILD) >$(GATE_OUT)/tb/build.log 2>&1 \
	  || { tail -40 $(GATE_OUT)/tb/build.log; echo "gate-test: FAIL in the build"; exit 1; }
	@$(TB_PY) dv/scripts/run_tests.py --out $(GATE_OUT)/tb --seed $(TB_SEED) -j 1 \
	  --known /dev/null $(GATE_BUILD):$(GATE_TEST)

# Reset from unknown state in Icarus with the PDK's own cell models
gate-reset: gate-netlist
	@mkdir -p $(GATE_OUT)/reset
	@python3 dv/gate/credit_probe.py $(GATE_NETLIST) $(GATE_OUT)/reset/gate_credit.svh
	@echo "gate-reset: building the $(GATE_BUILD) bench on $(GATE_NETLIST) in Icarus"
	@iverilog -g2012 -o $(GATE_OUT)/reset/tb_gate_reset -I $(GATE_OUT)/reset \
	  $(subst +define+,-D,$(GATE_DEFS)) rtl/common/gk_pkg.sv $(addprefix dv/macros/,$(shell cat dv/macros/macros.f)) \
	  $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v $(GATE_NETLIST) \
	  dv/gate/tb_gate_reset.sv >$(GATE_OUT)/reset/build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(GATE_OUT)/reset/build.log | tail -40; echo "gate-reset: FAIL in the build"; exit 1; }
	@set -o pipefail; vvp -n $(GATE_OUT)/reset/tb_gate_reset | tee $(GATE_OUT)/reset/run.log
	@grep -q "^TEST gate_reset PASSED" $(GATE_OUT)/reset/run.log
