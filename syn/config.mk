# OpenROAD flow (ORFS) design config for stf_top on ASAP7. The build is STF_BUILD
# (default, reduced, ...: rtl/stf_<build>.f); `make synth` and `make pnr` pass it.
# Synthesis is bottom-up (syn/synth_units.py): STF_TOP names one unit (with STF_PIPE for
# the per-pipe units), or stf_top with every unit a black box.
STF_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
STF_BUILD ?= default
STF_FLIST := $(STF_ROOT)/rtl/stf_$(STF_BUILD).f
STF_TOP   ?= stf_top
STF_UNITS  = stf_ing stf_sch stf_rd stf_fcm stf_buf stf_lnk stf_adm stf_cng stf_qm stf_mcr \
             stf_csr

export PLATFORM        = asap7
export DESIGN_NAME     = $(STF_TOP)
ifeq ($(STF_TOP),stf_top)
export DESIGN_NICKNAME = stf_$(STF_BUILD)
export SYNTH_BLACKBOXES = $(if $(STF_WHOLE),,$(STF_UNITS))
STF_FLAT = $(if $(STF_WHOLE),,1)
else ifneq ($(STF_PIPE),)
export DESIGN_NICKNAME = stf_$(STF_BUILD)_$(STF_TOP)_p$(STF_PIPE)
export VERILOG_TOP_PARAMS = PIPE $(STF_PIPE)
else
export DESIGN_NICKNAME = stf_$(STF_BUILD)_$(STF_TOP)
endif

# Defines from the build's file list, sources from rtl/stf_files.f and syn/stf_syn.f
# (macro tile module and black-box stubs); the flow adds -D SYNTHESIS.
STF_LIST_WORDS  = $(shell sed 's|//.*||' $(1))
export VERILOG_DEFINES = $(patsubst +define+%,-D %,$(filter +define+%,$(call STF_LIST_WORDS,$(STF_FLIST))))
export VERILOG_FILES   = $(addprefix $(STF_ROOT)/,$(filter %.sv,\
                           $(call STF_LIST_WORDS,$(STF_ROOT)/rtl/stf_files.f) \
                           $(call STF_LIST_WORDS,$(STF_ROOT)/syn/stf_syn.f)))
export SDC_FILE        = $(STF_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
# The flow's area script for ABC (one delay-targeted mapping pass at the clock period, then
# buffering and sizing): the speed script's five passes ran over 30 min on a single unit
# here, and ABC maps the units one after another
export ABC_AREA           = 1
# Units stay modules so that area and paths are reported per unit
export SYNTH_HIERARCHICAL = $(if $(STF_FLAT),0,1)
export SYNTH_CANONICALIZE_TCL = $(STF_ROOT)/syn/keep_units.tcl
# No adder map: the flow's ripple full-adder mapping is slower than Yosys' own
export ADDER_MAP_FILE     =

STF_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_64x256 fakeram7_256x32 \
             fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
             fakeram_256x128 fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 \
             fakeram_64x22 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(STF_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(STF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Synthesis maps at the slow corner; timing is reported at both
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
