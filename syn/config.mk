# ============================================================================
# config.mk
# OpenROAD flow settings for Scioto-NPU on ASAP7
# ============================================================================

# SCN_TOP names the module to build and SCN_FLIST its file list. SCN_PARAMS
# holds top-level parameter overrides for reduced layout builds, SCN_DEFINES
# extra Verilog defines (the array size of a reduced top) and SCN_BLACKBOXES
# modules that are synthesized on their own and left as black boxes.
SCN_ROOT       := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SCN_TOP        ?= scn_npu_top
SCN_FLIST      ?= $(SCN_ROOT)/rtl/scn_npu.f
SCN_PARAMS     ?=
SCN_DEFINES    ?=
SCN_BLACKBOXES ?=

export PLATFORM            = asap7
export DESIGN_NAME         = $(SCN_TOP)
export DESIGN_NICKNAME     = $(SCN_TOP)
# The source of a unit taken as an abstract is left out, so that the
# instance is imported from the abstract's Liberty cell. The frontend
# would otherwise give a blackboxed instance the module's generate
# variables as parameters, which the Liberty cell does not have.
export VERILOG_FILES       = $(filter-out $(foreach u,$(SCN_ABSTRACTS),%/$(u).sv), \
                             $(shell $(SCN_ROOT)/scripts/flist.sh $(SCN_FLIST)))
export VERILOG_DEFINES     = -D SCN_ASAP7 $(SCN_DEFINES)
export VERILOG_TOP_PARAMS  = $(SCN_PARAMS)
export SDC_FILE            = $(SCN_ROOT)/syn/constraint.sdc

# -noabc drops only the generic ABC pass of the Yosys synth command. Cell
# mapping still runs the speed script, one kept module at a time. The
# hierarchical script runs the coarse passes twice and gives SYNTH_ARGS to
# the second run only. -noshare keeps the SAT-based resource sharing out of
# the second run, where it repeats the first, because it was the longest
# pass of the top's first coarse run.
export SYNTH_HDL_FRONTEND  = slang
# The flow reads module lists back from Yosys output captured with tee -s,
# so log time stamps (-t) break the area conversion after the first coarse
# run with "module not found". -d gives the time of every pass at exit.
export YOSYS_FLAGS         = -v 3 -d
# Instance caching makes the frontend emit one module per parameter set
# instead of one per instance, so the 1,024 PEs are mapped once. A Liberty
# cell has no parameters, so the parameters that a parent gives a unit taken
# as an abstract are dropped instead of failing elaboration. The abstract is
# cut at the parameters of the unit's own entry in scripts/flow.sh, and the
# parent's entry must agree with them.
export SYNTH_SLANG_ARGS    = --disable-instance-caching=false -Wno-undefined-param-override
export SYNTH_ARGS          = -noabc -noshare
export SYNTH_HIERARCHICAL  = 1

# SCN_SHARE = 0 keeps resource sharing out of the first coarse run as well.
# That run takes no SYNTH_ARGS, so the unit is built by the flat script with
# every module marked keep_hierarchy, which leaves the same hierarchy and runs
# the coarse passes once with -noshare. The vector unit is built this way.
# Its tile reader once converted 32 MX lanes in one module, whose 96
# shifters sharing proved non-exclusive pair by pair, about 0.55 s a pair.
# The conversion is now one module per lane, but no unit run with sharing
# has completed yet (implementation document, section 3.2).
SCN_SHARE         ?= 1
ifeq ($(SCN_SHARE),0)
export SYNTH_HIERARCHICAL     = 0
export SYNTH_CANONICALIZE_TCL = $(SCN_ROOT)/syn/keep_hierarchy.tcl
endif
export SYNTH_BLACKBOXES    = $(SCN_BLACKBOXES)
export ADDER_MAP_FILE      =

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------
# SCN_ABSTRACTS names units that enter the build as the LEF and Liberty
# abstract that scripts/flow.sh macro made of them under SCN_ABSTRACT_HOME.
# Each corner reads its own Liberty model of the abstract.
SCN_MACROS                 = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256
SCN_ABSTRACTS             ?=
SCN_ABSTRACT_HOME         ?= $(SCN_ROOT)/build/syn
SCN_ABSTRACT_DIRS          = $(foreach u,$(SCN_ABSTRACTS),$(SCN_ABSTRACT_HOME)/$(u)/results/asap7/$(u)/base/$(u))
SCN_RAM_LIBS               = $(foreach m,$(SCN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export ADDITIONAL_LEFS     = $(foreach m,$(SCN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef) \
                             $(foreach d,$(SCN_ABSTRACT_DIRS),$(d).lef)
export ADDITIONAL_LIBS     = $(SCN_RAM_LIBS) $(foreach d,$(SCN_ABSTRACT_DIRS),$(d)_WC.lib)
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*

# A build that takes abstracts has its macros placed in fixed rows by
# syn/macro_place.tcl, so the flow's macro placer finds none left to place.
# Its clustering splits the flat netlist around the macros by repeated
# partitioning, and on scn_cmd_decode with one scn_cmd_geom macro it was
# still partitioning after 13 minutes. A handful of large macros needs no
# such search. The same builds take their power grid from syn/pdn.tcl.
ifneq ($(strip $(SCN_ABSTRACTS)),)
export MACRO_PLACEMENT_TCL = $(SCN_ROOT)/syn/macro_place.tcl
export PDN_TCL             = $(SCN_ROOT)/syn/pdn.tcl
endif

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(SCN_RAM_LIBS) \
                             $(foreach d,$(SCN_ABSTRACT_DIRS),$(d)_BC.lib)

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
# Unit builds have thousands of pins on a small core, so the core is kept
# sparse and pins may sit on every track.
export CORE_UTILIZATION    ?= 30
export PLACE_DENSITY       ?= 0.60
export PLACE_PINS_ARGS     ?= -min_distance 1 -min_distance_in_tracks
export SKIP_LAST_GASP      ?= 1

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------
# Hold is repaired after clock tree synthesis and global routing to 25 ps
# above zero, because detailed routing moves hold paths by a few picoseconds
# after the last repair (a routed unit once ended at -2.4 ps at the fast
# corner with no margin).
export HOLD_SLACK_MARGIN   ?= 25
