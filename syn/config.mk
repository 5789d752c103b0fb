# ============================================================================
# config.mk : OpenROAD flow design configuration for ASAP7
# ============================================================================

# ----------------------------------------------------------------------------
# Build selection
# ----------------------------------------------------------------------------
GK_BUILD     ?= large
GK_PNR_SETS  ?= 0
GK_TOP       ?= gk_slc
GK_PARAMS    ?=
GK_ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
GK_FILELIST  ?= $(GK_ROOT)/rtl/gk_slc_$(GK_BUILD).f

export PLATFORM     = asap7
export DESIGN_NAME  = $(GK_TOP)
export FLOW_VARIANT = $(GK_BUILD)$(if $(filter 1,$(GK_PNR_SETS)),_pnr)

# ----------------------------------------------------------------------------
# Sources from the file list
# ----------------------------------------------------------------------------
# The list is expanded through nested -f files. Relative paths are taken
# from the repository root, as they are for lint and simulation.
GK_LIST_WORDS := $(shell cd $(GK_ROOT) && awk ' \
    function expand(name,    line, word, count) { \
        while ((getline line < name) > 0) { \
            count = split(line, word, " "); \
            if (count == 0 || substr(word[1], 1, 2) == "//") continue; \
            if (word[1] == "-f") expand(word[2]); else print word[1]; \
        } \
        close(name); \
    } \
    BEGIN { expand(ARGV[1]); exit }' $(GK_FILELIST))

gk_path = $(if $(filter /%,$(1)),$(1),$(GK_ROOT)/$(1))

export VERILOG_FILES        = $(foreach file,$(filter %.v %.sv,$(GK_LIST_WORDS)),$(call gk_path,$(file)))
export VERILOG_INCLUDE_DIRS = $(foreach dir,$(patsubst +incdir+%,%,$(filter +incdir+%,$(GK_LIST_WORDS))),$(call gk_path,$(dir)))
export VERILOG_DEFINES      = $(foreach name,$(patsubst +define+%,%,$(filter +define+%,$(GK_LIST_WORDS))),-D $(name)) \
                              $(if $(filter 1,$(GK_PNR_SETS)),-D GK_PNR_SETS)
export SDC_FILE             = $(GK_ROOT)/syn/constraints.sdc

# A unit laid out alone takes the parameters of its instance in gk_slc
# where they differ from the module defaults (name value pairs).
export VERILOG_TOP_PARAMS   = $(GK_PARAMS)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# ABC maps one module at a time with the area script. A flat run of one
# slave port and the two schedulers already took 4.3 GB in ABC, and the
# speed script spent 20 minutes on the read half of one slave port.
export SYNTH_HIERARCHICAL ?= 1
export ABC_AREA           ?= 1

# ----------------------------------------------------------------------------
# RAM macros behind gk_ram_1rw and gk_ram_1r1w
# ----------------------------------------------------------------------------
GK_MACROS = fakeram7_64x21    \
            fakeram7_64x25    \
            fakeram7_64x28    \
            fakeram7_64x256   \
            fakeram7_128x64   \
            fakeram7_256x32   \
            fakeram7_256x34   \
            fakeram7_256x256  \
            fakeram7_2048x39  \
            fakeregfile_32x46 \
            fakeregfile_64x64 \
            fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(GK_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# The macro libraries have one corner only, so both corners share them.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 30
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.55
export MACRO_PLACE_HALO   = 2 2

# Hold is repaired to a 20 ps margin at clock tree synthesis and global
# routing, because detailed routing took up to 4 ps from input-to-macro
# hold paths that global routing had left just above zero.
export HOLD_SLACK_MARGIN  = 20

# ----------------------------------------------------------------------------
# Host
# ----------------------------------------------------------------------------
export NUM_CORES ?= $(shell nproc)
