export PLATFORM = asap7
export IB_UNIT ?= ib_top
export DESIGN_NAME = $(IB_UNIT)
export DESIGN_NICKNAME = $(IB_UNIT)

# SOURCES
# Packages are read first and the remaining modules are found in rtl/ by name.
# A part that needs parameters of its own instance is a wrapper in syn/parts.
IB_UNIT_FILE = $(firstword $(wildcard $(IB_ROOT)/syn/parts/$(IB_UNIT).sv) \
  $(IB_ROOT)/rtl/$(IB_UNIT).sv)
export VERILOG_FILES = $(IB_ROOT)/rtl/ib_pkg.sv \
  $(filter-out $(IB_ROOT)/rtl/ib_pkg.sv,$(wildcard $(IB_ROOT)/rtl/*_pkg.sv)) \
  $(IB_UNIT_FILE)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_SLANG_ARGS = -y $(IB_ROOT)/rtl
export VERILOG_DEFINES = -D IB_ASAP7_MACROS
export SYNTH_ARGS = -noabc
export SYNTH_BLACKBOXES = $(IB_BLACKBOXES)
export SDC_FILE = $(IB_ROOT)/syn/ib_top.sdc

# LIBRARIES
export CORNER = WC
export CORNERS = WC BC
export IB_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64 \
  fakeram7_128x64 fakeram7_256x32 fakeram7_256x256 fakeram7_2048x39
export ADDITIONAL_LIBS = $(foreach m,$(IB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export ADDITIONAL_LEFS = $(foreach m,$(IB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Adders are left to ABC rather than mapped to the full-adder cells.
export ADDER_MAP_FILE :=

# LAYOUT
# Set by make pnr. Per-unit floorplans are passed on its command line.
export IB_TIME_RESET ?= 0
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# Hold is repaired 20 ps past zero after clock tree synthesis and global
# routing. With no margin, ib_axw came out of detailed routing 2 ps short at
# the inputs into its register file.
export HOLD_SLACK_MARGIN ?= 20
