# Synthesis and layout rules

SYN_HOME := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
SYN_ROOT := $(patsubst %/,%,$(dir $(SYN_HOME)))

# Without UNIT, make synth and make pnr take every unit in turn. gk_tm holds only the unit
# instances, and at either build it is far beyond what the flow finishes in this machine's memory.
UNIT ?= all
BUILD ?= default
SYN_CORES ?= 2
SYN_ALL_UNITS := gk_ingress gk_admit gk_bufmgr gk_reorder gk_rtimer gk_qmgr gk_sched gk_shaper \
                 gk_egress gk_csr

# Per-unit synthesis options
# ABC's area script maps in one pass. The flow's default speed script iterates five times and
# spent 45 to 80 minutes in ABC on flat runs of gk_qmgr, gk_reorder and gk_ingress. gk_reorder and
# gk_sched keep their hierarchy, so that ABC maps one module at a time. Layout runs use the area
# script and rely on the flow's timing repair after placement.
SYN_ABC_AREA_UNITS := gk_qmgr gk_reorder gk_ingress
SYN_HIERARCHICAL_UNITS := gk_reorder gk_sched
SYN_ABC_AREA ?= $(if $(filter $(UNIT),$(SYN_ABC_AREA_UNITS)),1,0)
SYN_HIERARCHICAL ?= $(if $(filter $(UNIT),$(SYN_HIERARCHICAL_UNITS)),1,0)
PNR_MOCK_MEMORIES ?= 0
SYN_WORK = $(abspath $(or $(OUT),build))/syn
SYN_UNITS := gk_ingress gk_admit gk_bufmgr gk_reorder gk_rtimer gk_qmgr gk_sched gk_shaper gk_egress \
             gk_csr gk_tm

# Unit sources
# The shaper is listed with the scheduler sources, and the timer wheel with the reorder sources
syn_folder = $(if $(filter gk_tm,$(1)),top/tm,$(if $(filter gk_shaper,$(1)),sched/sched,$(if \
  $(filter gk_rtimer,$(1)),reorder/reorder,$(patsubst gk_%,%,$(1))/$(patsubst gk_%,%,$(1)))))
SYN_LISTS = $(if $(filter gk_tm,$(UNIT)),,$(SYN_ROOT)/rtl/common/common.f) \
            $(SYN_ROOT)/rtl/$(call syn_folder,$(UNIT)).f

SYN_TOP = $(UNIT)

SYN_DEFINES = $(subst +define+,-D,$(BUILD_DEFS_$(BUILD)))

# Flow invocation
# The flow runs in a clean make environment, so this Makefile's own variables (UNIT, BUILD,
# OUT) cannot leak into it.
syn_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS TMPDIR=/tmp \
  GK_UNIT=$(UNIT) GK_BUILD=$(BUILD) GK_TOP=$(SYN_TOP) GK_SYN_DIR=$(SYN_HOME) \
  GK_MOCK_MEMORIES=$(2) GK_SYNTH_HIERARCHICAL=$(SYN_HIERARCHICAL) GK_ABC_AREA=$(SYN_ABC_AREA) \
  GK_FILES="$$files" GK_INCDIRS="$$incdirs" GK_DEFINES="$(SYN_DEFINES)" \
  make --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_HOME)/config.mk \
  WORK_HOME=$(SYN_WORK) FLOW_VARIANT=$(1) NUM_CORES=$(SYN_CORES)

syn_sources = files="$$(python3 $(SYN_HOME)/flist.py files $(SYN_LISTS))"; \
  incdirs="$$(python3 $(SYN_HOME)/flist.py incdirs $(SYN_LISTS))"

syn_nick = $(UNIT)_$(BUILD)
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(syn_nick)/synth
SYN_LOGS = $(SYN_WORK)/logs/asap7/$(syn_nick)/synth
SYN_OBJECTS = $(SYN_WORK)/objects/asap7/$(syn_nick)/synth
PNR_LOGS = $(SYN_WORK)/logs/asap7/$(syn_nick)/pnr

.PHONY: synth synth-check synth-timing pnr

synth-check:
	@test "$(UNIT)" != all || { echo "synth: name a unit with UNIT=<unit>"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -n "$(filter $(UNIT),$(SYN_UNITS))" || \
	  { echo "synth: unknown unit '$(UNIT)', expected one of $(SYN_UNITS)"; exit 1; }
	@test -n "$(filter $(BUILD),$(BUILDS))" || \
	  { echo "synth: unknown build '$(BUILD)', expected one of $(BUILDS)"; exit 1; }

# Run a target on every unit
# Each unit runs to its end even when an earlier one failed, and the run fails if any unit did.
syn_every = failed=; for unit in $(SYN_ALL_UNITS); do \
    echo "$(1): unit $$unit"; \
    $(MAKE) --no-print-directory $(1) UNIT=$$unit || failed="$$failed $$unit"; \
  done; \
  if [ -n "$$failed" ]; then echo "$(1): FAIL in$$failed"; exit 1; fi; \
  echo "$(1): PASS on every unit ($(SYN_ALL_UNITS))"

# Logic synthesis and pre-placement timing
ifeq ($(UNIT),all)
synth:
	@$(call syn_every,synth)
else
synth: synth-check
	@echo "synth: $(UNIT) ($(SYN_TOP)) at build $(BUILD) on $(SYN_CORES) cores, ABC_AREA=$(SYN_ABC_AREA) hierarchical=$(SYN_HIERARCHICAL)"
	@set -eo pipefail; $(syn_sources); \
	$(call syn_flow,synth,1) clean_synth >/dev/null; \
	rm -f $(SYN_REPORTS)/timing_summary.txt $(SYN_REPORTS)/timing_paths.rpt; \
	mkdir -p $(SYN_LOGS); echo "synth: yosys, log in $(SYN_LOGS)"; \
	$(call syn_flow,synth,1) synth > $(SYN_LOGS)/flow.log 2>&1 || \
	  { tail -30 $(SYN_LOGS)/flow.log; echo "synth: FAIL in the flow"; exit 1; }; \
	echo "synth: timing on data pins"; \
	$(call syn_flow,synth,1) vars >/dev/null; \
	bash -c "source $(SYN_OBJECTS)/vars.sh && export SCRIPTS_DIR=$(FLOW_HOME)/scripts && \
	  cd $(SYN_OBJECTS) && \
	  openroad -no_init -no_splash -exit -threads $(SYN_CORES) $(SYN_HOME)/timing.tcl" \
	  > $(SYN_LOGS)/timing.log 2>&1 || \
	  { tail -30 $(SYN_LOGS)/timing.log; echo "synth: FAIL in the timing run"; exit 1; }; \
	python3 $(SYN_HOME)/summary.py $(SYN_REPORTS)
endif

# Timing run alone, on the netlist of the last synth of this unit and build
synth-timing: synth-check
	@test -f $(SYN_WORK)/results/asap7/$(syn_nick)/synth/1_synth.odb || \
	  { echo "synth-timing: no netlist of $(UNIT) at build $(BUILD), run make synth first"; exit 1; }
	@set -eo pipefail; $(syn_sources); \
	rm -f $(SYN_REPORTS)/timing_summary.txt $(SYN_REPORTS)/timing_paths.rpt; \
	echo "synth-timing: $(UNIT) at build $(BUILD)"; \
	$(call syn_flow,synth,1) vars >/dev/null; \
	bash -c "source $(SYN_OBJECTS)/vars.sh && export SCRIPTS_DIR=$(FLOW_HOME)/scripts && \
	  cd $(SYN_OBJECTS) && \
	  openroad -no_init -no_splash -exit -threads $(SYN_CORES) $(SYN_HOME)/timing.tcl" \
	  > $(SYN_LOGS)/timing.log 2>&1 || \
	  { tail -30 $(SYN_LOGS)/timing.log; echo "synth: FAIL in the timing run"; exit 1; }; \
	python3 $(SYN_HOME)/summary.py $(SYN_REPORTS)

# Full layout at both corners, for release runs
# Memories stay whole here. Setting PNR_MOCK_MEMORIES=1 shrinks them as in synth, which gives a
# layout of the logic alone and is never a release result. The layout runs at the small build
# unless BUILD is given, because the default build is far beyond what the flow routes here.
PNR_REPORTS = $(SYN_WORK)/reports/asap7/$(syn_nick)/pnr

# Record the commit of the sources, marked when rtl/ or syn/ differ from it
pnr_commit = git -C $(SYN_ROOT) rev-parse --short HEAD | tr -d '\n'; \
  git -C $(SYN_ROOT) diff --quiet HEAD -- rtl syn || printf ' with local changes'; echo

# PNR_STEP=grt stops after global routing, so that detailed routing, which needs several GB,
# can wait for free memory. A later make pnr goes on from the results already on disk.
PNR_STEP ?= finish

# Let hold repair use the hold buffers in every unit but gk_admit
# With 50 ps of hold uncertainty gk_qmgr and gk_rtimer need more BUFx2 than the flow's repair
# limit: gk_qmgr at the write pins of its register files, which take them straight from rising-edge
# flip-flops, and gk_rtimer on the short paths between the flip-flops of its queue of due lists.
# gk_ingress ended its last finished layout at 10 ps of uncertainty with 21.9 ps of BC hold slack,
# so it needs about 18 ps more repair at 50 ps. The other units that take register file inputs
# from rising-edge flip-flops (gk_egress, gk_csr, gk_reorder, gk_sched) are given the same cells,
# as are gk_bufmgr and gk_shaper. gk_admit passed with BUFx2 alone. Only HB1xp67 to HB4xp67, about
# 2.5 times the delay of a BUFx2 each, come off the platform's list of barred fractional-size
# cells. The list is passed on the command line because the platform's config.mk sets it after
# the design's.
PNR_XP_CELLS := $(shell grep -o '^MACRO [A-Za-z0-9_]*xp[A-Za-z0-9_]*' \
  $(FLOW_HOME)/platforms/asap7/lef/asap7sc7p5t_28_R_1x_220121a.lef 2>/dev/null | cut -d' ' -f2 | \
  grep -v '^HB')
PNR_HOLD_BUFFER_UNITS = $(filter-out gk_admit,$(SYN_ALL_UNITS))
PNR_DONT_USE = *x1p*_ASAP7* $(PNR_XP_CELLS) SDF* ICG*
pnr_dont_use = $(if $(filter $(UNIT),$(PNR_HOLD_BUFFER_UNITS)),DONT_USE_CELLS="$(PNR_DONT_USE)")

.PHONY: pnr-report
pnr pnr-report: BUILD = small
pnr: SYN_ABC_AREA = 1
pnr: SYN_HIERARCHICAL = 0

ifeq ($(UNIT),all)
pnr:
	@$(call syn_every,pnr)

pnr-report:
	@$(call syn_every,pnr-report)
else
pnr: synth-check
	@echo "pnr: $(UNIT) ($(SYN_TOP)) at build $(BUILD) on $(SYN_CORES) cores, ABC_AREA=$(SYN_ABC_AREA) hierarchical=$(SYN_HIERARCHICAL), to step $(PNR_STEP)"
	@set -eo pipefail; $(syn_sources); mkdir -p $(PNR_LOGS); \
	{ $(pnr_commit); } > $(PNR_LOGS)/commit.txt; \
	$(call syn_flow,pnr,$(PNR_MOCK_MEMORIES)) $(pnr_dont_use) $(PNR_STEP) 2>&1 | \
	  tee $(PNR_LOGS)/$(if $(filter finish,$(PNR_STEP)),flow,flow_$(PNR_STEP)).log; \
	echo "pnr: reports in $(PNR_REPORTS)"
	@$(if $(filter finish,$(PNR_STEP)),python3 $(SYN_HOME)/pnr_summary.py $(PNR_REPORTS) $(PNR_LOGS),\
	  echo "pnr: stopped after step $(PNR_STEP) as asked, so there are no layout figures")

# Figures of a finished layout
pnr-report:
	@python3 $(SYN_HOME)/pnr_summary.py $(PNR_REPORTS) $(PNR_LOGS)
endif

# Synthesis step of the layout alone, whose netlist the gate-level checks can take
PNR_NETLIST = $(SYN_WORK)/results/asap7/$(syn_nick)/pnr/1_2_yosys.v

.PHONY: pnr-synth
pnr-synth: BUILD = small
pnr-synth: SYN_ABC_AREA = 1
pnr-synth: SYN_HIERARCHICAL = 0

pnr-synth: synth-check
	@echo "pnr-synth: $(UNIT) ($(SYN_TOP)) at build $(BUILD) on $(SYN_CORES) cores, ABC_AREA=$(SYN_ABC_AREA) hierarchical=$(SYN_HIERARCHICAL)"
	@set -eo pipefail; $(syn_sources); mkdir -p $(PNR_LOGS); \
	$(call syn_flow,pnr,$(PNR_MOCK_MEMORIES)) clean_synth >/dev/null; \
	$(call syn_flow,pnr,$(PNR_MOCK_MEMORIES)) $(PNR_NETLIST) > $(PNR_LOGS)/synth.log 2>&1 || \
	  { tail -30 $(PNR_LOGS)/synth.log; echo "pnr-synth: FAIL in the flow"; exit 1; }
	@grep "Peak memory" $(PNR_LOGS)/1_*.log
	@echo "pnr-synth: netlist in $(PNR_NETLIST)"

# Gate-level checks of the layout netlist
-include $(SYN_ROOT)/dv/gate/gate.mk
