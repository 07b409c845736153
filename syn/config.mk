# Arezzo-NFC on ASAP7

export PLATFORM = asap7
export DESIGN_NAME ?= anf_top

ANF_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

# Full-size sources, packages first
ANF_RTL := $(ANF_ROOT)/rtl
ANF_PACKAGES := $(ANF_RTL)/anf_pkg.sv $(filter-out $(ANF_RTL)/anf_pkg.sv,$(sort $(wildcard $(ANF_RTL)/anf_*_pkg.sv)))
export VERILOG_FILES = $(ANF_PACKAGES) $(filter-out %_pkg.sv %/anf_top_ci.sv,$(sort $(wildcard $(ANF_RTL)/*.sv)))
export VERILOG_DEFINES = -DANF_ASAP7_MACROS
export SDC_FILE = $(ANF_ROOT)/syn/constraint.sdc

# Synthesis. SAT-based resource sharing is skipped because on the bit-flipping
# decoders it runs far longer than the rest of synthesis together.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -noshare
export ADDER_MAP_FILE =

# The hazard CAM keeps 1,024 LPNs of 32 bits in flops, because every entry is
# compared in every cycle, and Yosys infers that array as a 32,768-bit memory.
# Every other array above 4,096 bits goes through the RAM wrappers' tiles.
export SYNTH_MEMORY_MAX_BITS = 32768

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM tiles used by the anf_ram_sp and anf_ram_1r1w wrappers
ANF_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(ANF_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ANF_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55

# Layout reports, read by syn/pnr_check.py
export POST_FINAL_REPORT_TCL = $(ANF_ROOT)/syn/corners.tcl
