# Gakyid-TM flow configuration

# Design, taken from syn.mk
export PLATFORM = asap7
export DESIGN_NAME = $(GK_TOP)
export DESIGN_NICKNAME = $(GK_UNIT)_$(GK_BUILD)
export VERILOG_FILES = $(GK_FILES)
export VERILOG_INCLUDE_DIRS = $(GK_INCDIRS)
export VERILOG_DEFINES = $(GK_DEFINES)
export SDC_FILE = $(GK_SYN_DIR)/constraints.sdc

# RAM macros, the shapes that gk_ram_pkg can choose
GK_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
            fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(GK_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(GK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = $(or $(GK_SYNTH_HIERARCHICAL),0)
export ABC_AREA = $(or $(GK_ABC_AREA),0)
export ADDER_MAP_FILE :=

# Group a hierarchical run
# A unit with a groups script keeps only the modules that the script marks, because the
# platform's keep size of 1,000 gates leaves hundreds of small modules for ABC to map one by one.
GK_GROUPS = $(wildcard $(GK_SYN_DIR)/$(GK_UNIT)_groups.tcl)
ifeq ($(GK_SYNTH_HIERARCHICAL),1)
ifneq ($(GK_GROUPS),)
export SYNTH_CANONICALIZE_TCL = $(GK_GROUPS)
export SYNTH_MINIMUM_KEEP_SIZE = 1000000000
endif
endif

# Memories over SYNTH_MEMORY_MAX_BITS shrink to one row in the logic runs. The layout runs
# turn this off, so a memory that is not a macro stops synthesis there.
export SYNTH_MOCK_LARGE_MEMORIES = $(GK_MOCK_MEMORIES)

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# CORE_UTILIZATION counts the macros. Most of the area of gk_qmgr and gk_bufmgr is macros, so at
# 40 their rows would stay nearly empty, and the detailed router's memory grows with the row area
# (gk_qmgr reached 10 GB in its first pass). gk_qmgr at 50 gives its standard cells 30% of the
# rows, as gk_admit has at 40. gk_bufmgr, whose 27 fakeram7_2048x39 take almost all of its area, is
# placed at 70, because on a larger die its clock tree and the falling-edge macro addresses span
# too far for the cycle (at 40 the reset recovery to init_done_o missed by 28.2 ps and at 60 a
# macro address by 3.3 ps after global routing).
GK_UTILIZATION_gk_qmgr = 50
GK_UTILIZATION_gk_bufmgr = 70
export CORE_UTILIZATION = $(or $(GK_UTILIZATION_$(GK_UNIT)),40)
export PLACE_DENSITY = 0.55

# The macro pins, clocks included, sit on the left edge of each macro. With a 2 um halo the macro
# placer packs gk_qmgr's 32 register files into blocks whose inner channels hold no rows, so the
# clock tree's leaf buffers for them were legalized up to 72 um away. Their clocks then came up to
# 170 ps after the flip-flops' at BC, and after routing one write address missed hold. A 4 um
# vertical halo leaves rows between the macro rows, next to the clock pins. gk_bufmgr, whose 35
# macros are packed the same way, takes the same halo.
GK_HALO_gk_qmgr = 2 4
GK_HALO_gk_bufmgr = 2 4
export MACRO_PLACE_HALO = $(or $(GK_HALO_$(GK_UNIT)),2 2)
export GDS_ALLOW_EMPTY = fake.*

# Timing repair
export HOLD_SLACK_MARGIN = 20
export SETUP_SLACK_MARGIN = 0

# Keep cells out of the design
# The platform's list, which bars every fractional-size (xp) cell for its difficult pin access, is
# kept as it is, so ASAP7's hold buffers HB1xp67 to HB4xp67 are not used and hold repair inserts
# BUFx2. The layouts of gk_qmgr, gk_rtimer and gk_ingress take the hold buffers off the list (see
# syn.mk).

# Per-corner figures for pnr_summary.py
export POST_FINAL_REPORT_TCL = $(GK_SYN_DIR)/pnr_report.tcl
