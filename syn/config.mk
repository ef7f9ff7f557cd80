# ============================================================================
# config.mk : OpenROAD flow setup of smb_top on ASAP7
# ============================================================================

SMB_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
SMB_CONFIG ?= tile

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
# The sources and the -G overrides of a configuration are taken from its own
# file list (rtl/smb_tile.f or rtl/smb_reduced.f), so lint, simulation and
# synthesis always read the same design.
SMB_FILE_LIST  := $(SMB_ROOT)/rtl/smb_$(SMB_CONFIG).f
SMB_FILE_WORDS := $(shell cat $(SMB_FILE_LIST))

ifeq ($(SMB_FILE_WORDS),)
  $(error file list $(SMB_FILE_LIST) is missing or empty)
endif

export DESIGN_NAME          = smb_top
export PLATFORM             = asap7

export VERILOG_FILES        = $(addprefix $(SMB_ROOT)/,$(filter %.v,$(SMB_FILE_WORDS)))
export VERILOG_INCLUDE_DIRS = $(SMB_ROOT)/rtl/include
export VERILOG_TOP_PARAMS   = $(subst =, ,$(patsubst -G%,%,$(filter -G%,$(SMB_FILE_WORDS))))
export SDC_FILE             = $(SMB_ROOT)/syn/constraint.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# Yosys skips its generic ABC pass, so gates are mapped once, by the
# timing-driven ABC run against the slow library.
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc

# The design is mapped flat. Keeping the hierarchy of modules above 2,000 NAND2
# equivalents (SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=2000 on the make
# command line) shortens the full tile's run from about 75 to about 52
# minutes, but the RA slices then lose the optimization across their
# submodules and their worst setup slack falls by 20 to 80 ps.

# The diagnostic log holds 32 records of 180 bits (5,760 bits). The platform
# has no RAM macro of that shape, so the log stays in flops, and the limit on
# arrays kept as flops is raised just above it.
export SYNTH_MEMORY_MAX_BITS = 6144

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# The platform maps against the fast library unless told otherwise. Mapping
# against the slow one lets ABC size gates for the setup corner.
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
