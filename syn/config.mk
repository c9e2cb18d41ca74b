# OpenROAD flow (ORFS) design config for stf_top on ASAP7. The build is STF_BUILD
# (default, reduced, ...: rtl/stf_<build>.f); `make synth` and `make pnr` pass it.
# Synthesis is bottom-up (syn/synth_units.py): STF_TOP names one unit (with STF_PIPE for
# the per-pipe units), or stf_top with every unit a black box.
STF_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
STF_BUILD ?= default
STF_FLIST := $(STF_ROOT)/rtl/stf_$(STF_BUILD).f
# A layout block (make pnr) is a unit, a per-pipe unit with its pipe (stf_ing_p0), or a
# sub-block (syn/synth_units.py, SUB_BLOCKS): the module, and where a module has several
# instances or is a sub-block in one instance only, the module and the instance
# (stf_lnk_mem_next is u_lnk.u_next, stf_mcr_rc_tbl0 is u_mcr.u_rc.g_tbl[0].u_tbl)
STF_SUB_BLOCKS = stf_buf_xbar stf_buf_bank stf_lnk_mem_link stf_lnk_mem_next \
                 stf_lnk_mem_info_lo stf_lnk_mem_info_hi stf_adm_q stf_adm_pg stf_qm_cnt \
                 stf_qm_node_next stf_qm_wq_info stf_qm_qstate0 stf_qm_qstate1 \
                 stf_csr_ctr_eq0 stf_csr_ctr_fq0 stf_csr_ctr_eq1 stf_csr_ctr_fq1 stf_csr_cq \
                 stf_csr_pfc stf_csr_sweep stf_mcr_rc_tbl0 stf_mcr_rc_tbl1 stf_mcr_out
STF_SUB_TOP = $(or $(if $(filter stf_lnk_mem_%,$(1)),stf_lnk_mem), \
                   $(if $(filter stf_csr_ctr_%,$(1)),stf_csr_ctr), \
                   $(if $(filter stf_qm_node_%,$(1)),stf_qm_node), \
                   $(if $(filter stf_qm_wq_%,$(1)),stf_qm_wq), \
                   $(if $(filter stf_qm_qstate%,$(1)),stf_qm_qstate), \
                   $(if $(filter stf_mcr_rc_tbl%,$(1)),stf_ram_tp), \
                   $(if $(filter stf_mcr_out,$(1)),stf_fifo),$(1))
# A glue block (stf_mcr_glue) is a unit less its sub-blocks: the unit's netlist with each
# sub-block a black box (syn/synth_units.py), laid out with the sub-blocks as macros. Its
# settings are its own (STF_UNIT is the block), not the whole unit's.
STF_GLUE_BLOCKS = $(addsuffix _glue,stf_buf stf_lnk stf_adm stf_qm stf_csr stf_mcr)
ifneq ($(filter $(STF_BLOCK),$(STF_SUB_BLOCKS)),)
STF_TOP   := $(strip $(call STF_SUB_TOP,$(STF_BLOCK)))
STF_UNIT  := $(STF_TOP)
else ifneq ($(filter $(STF_BLOCK),$(STF_GLUE_BLOCKS)),)
STF_TOP   := $(patsubst %_glue,%,$(STF_BLOCK))
STF_UNIT  := $(STF_BLOCK)
else ifneq ($(STF_BLOCK),)
STF_PIPE  := $(filter 0 1,$(lastword $(subst _p, ,$(STF_BLOCK))))
STF_TOP   := $(patsubst %_p$(STF_PIPE),%,$(STF_BLOCK))
STF_UNIT  := $(STF_TOP)
endif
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
ifneq ($(STF_BLOCK),)
export DESIGN_NICKNAME = stf_$(STF_BUILD)_$(STF_BLOCK)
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

export GDS_ALLOW_EMPTY  = fake.*

# ---- Layout (make pnr): floorplan to detailed route of one block --------------------
# The block's netlist is the one make synth left (STF_NETLIST, passed by syn/pnr_run.py).
ifneq ($(STF_BLOCK),)
export SYNTH_NETLIST_FILES = $(STF_NETLIST)
export SDC_FILE            = $(STF_ROOT)/syn/pnr.sdc
export STF_SDC_SHARED      = $(STF_ROOT)/syn/constraints.sdc

# Core utilization (% of the core taken by cells and macros). Pins sit on M4 (left,
# right) and M5 (top, bottom), one every two tracks (0.096 um): a die of side s has about
# 41 s slots, twice that with M6 and M7 added (STF_PIN_LAYERS_<unit> = 2). Detailed
# route holds every worker of a checkerboard pass (a quarter of the die) until the pass
# ends, so its peak memory grows with the die area and what lies on it: a die is no
# larger than its port bits need. stf_rd: 4,347 port bits, 5,602 um2 of cells and 16
# fakeregfile_64x64; stf_ing: 4,369 bits, 4,741 um2; stf_cng: 445 bits,
# 2,085 um2 (stf_rd and stf_ing: two pin layers). stf_sch: 1,125 bits now (4,651 when it
# was sized at 22 %), so its cells set the die as stf_cng's do. The macro blocks (stf_buf,
# stf_lnk) leave room for the channels between macros.
STF_UTIL_stf_cng = 50
STF_UTIL_stf_sch = 50
STF_UTIL_stf_ing = 50
STF_UTIL_stf_rd  = 40
STF_UTIL_stf_lnk = 30
STF_UTIL_stf_buf = 35
STF_PIN_LAYERS_stf_ing = 2
STF_PIN_LAYERS_stf_rd  = 2
# The sub-blocks of cells only (stf_csr_sweep: one fakeregfile_128x64) at 50 %, as
# stf_cng and stf_sch. At 50 % stf_qm_qstate<h> (2,261 port bits, 3,718 um2 of cells)
# and stf_adm_pg (2,224 bits, 4,133 um2) get a die of about 90 um, whose M4/M5 slots
# their pins would fill past half (61 %, 57 %): two layers. stf_buf_xbar: 12,762 bits on
# 4,023 um2 of cells, a die of about 245 um for 70 % of two layers' slots: 7 %.
$(foreach b,stf_csr_sweep stf_mcr_out stf_qm_cnt stf_qm_node_next \
  stf_qm_wq_info stf_qm_qstate0 stf_qm_qstate1 stf_adm_q stf_adm_pg,$(eval STF_UTIL_$(b) = 50))
STF_PIN_LAYERS_stf_qm_qstate = 2
STF_PIN_LAYERS_stf_adm_pg    = 2
STF_UTIL_stf_buf_xbar       = 7
STF_PIN_LAYERS_stf_buf_xbar = 2
ifeq ($(STF_PIN_LAYERS_$(STF_UNIT)),2)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
endif
# stf_lnk_mem_link: four fakeram7_2048x39 (20.3 x 166.6 um) in a row. At 40 % its square
# die (189 um) took 5.9 GB in the first half of detailed route's first pass, and macro
# placement left a third of it empty: the core is cut to the row of macros and a strip of
# cells (height 1.4 times the width, 58 %).
STF_UTIL_stf_lnk_mem_link   = 58
STF_ASPECT_stf_lnk_mem_link = 1.4
# The other stf_lnk_mem blocks hold eight of those macros: at 40 % their square die
# (266 um) is twice the link's first. Cut the same way, for two rows of four (2.8 high
# for 1 wide, 56 %): one row of eight at 58 % (0.75 high) left the macro placer 4 % of
# slack across and it found no placement (MPL-0040).
STF_LNK_MEM_8 = stf_lnk_mem_next stf_lnk_mem_info_lo stf_lnk_mem_info_hi
$(foreach b,$(STF_LNK_MEM_8),$(eval STF_UTIL_$(b) = 56)$(eval STF_ASPECT_$(b) = 2.8))
# stf_buf_bank: sixteen fakeram7_256x256 (33.3 x 84 um) and few cells; at 40 % its square
# die would be 334 um. Cut for four rows of four (2.2 high for 1 wide, 55 %).
STF_UTIL_stf_buf_bank   = 55
STF_ASPECT_stf_buf_bank = 2.2
# stf_mcr_rc_tbl<c>: eight fakeregfile_128x64 (8.4 x 33.6 um, 18.4 x 43.6 with the halo)
# and 252 cells; at 40 % the square core (75 um) holds less than the eight halos. Two rows
# of four fit at 30 % on a core 1.2 high for 1 wide (80 x 96 um).
$(foreach b,stf_mcr_rc_tbl0 stf_mcr_rc_tbl1,$(eval STF_UTIL_$(b) = 30)$(eval STF_ASPECT_$(b) = 1.2))
# The stf_csr sub-blocks: fakeregfile_64x64 of 14.4 x 34 um with their 3 um halo (below).
# The four of an event lane fit only in a row (57 um): 33 %, a 68 um core. The five of a
# free-queue lane, in a row (72 um) or three and two: 30 %, 79 um. stf_csr_cq's five at
# 45 % (80 um); stf_csr_pfc, mostly cells (two macros), at 50 % as stf_cng.
$(foreach b,stf_csr_ctr_eq0 stf_csr_ctr_eq1,$(eval STF_UTIL_$(b) = 33))
$(foreach b,stf_csr_ctr_fq0 stf_csr_ctr_fq1,$(eval STF_UTIL_$(b) = 30))
STF_UTIL_stf_csr_cq  = 45
STF_UTIL_stf_csr_pfc = 50
# stf_csr_ctr_eq1 and stf_csr_pfc at 33 % and 50 % kept five DRC violations (M1 and M3
# spacing, M4 shorts) from the fourth detailed-route pass on, each later pass taking more
# memory (4.3 GB at the sixth): a second attempt with more room, 30 % and 45 % (both clean).
STF_UTIL_stf_csr_ctr_eq1 = 30
STF_UTIL_stf_csr_pfc     = 45
export CORE_UTILIZATION  = $(or $(STF_UTIL_$(STF_BLOCK)),$(STF_UTIL_$(STF_UNIT)),40)
export CORE_ASPECT_RATIO = $(or $(STF_ASPECT_$(STF_BLOCK)),1)
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# Macros: a 5 um halo on each side makes a 10 um channel between two macros, about 200
# M5 and 270 M3 tracks across it for the 138 pins on a fakeram's edge (a 2 um halo packed
# the tiles of stf_lnk 4 um apart and its detailed route did not finish; a 10 um halo
# left no room for its cells at 30 %, MPL-0065); the rows stop 2 um short of the macro.
# stf_rd's fakeregfile_64x64 have their 208 pins on one 28 um edge at 0.135 um, each on
# an M4 track of its own that runs straight out: 3 um is enough there.
STF_HALO_stf_rd = 3 3
# The stf_csr sub-blocks hold the same fakeregfile_64x64 (stf_csr_sweep a _128x64): 3 um.
$(foreach b,stf_csr_ctr_eq0 stf_csr_ctr_eq1 stf_csr_ctr_fq0 stf_csr_ctr_fq1 stf_csr_cq \
  stf_csr_pfc stf_csr_sweep,$(eval STF_HALO_$(b) = 3 3))
export MACRO_PLACE_HALO  = $(or $(STF_HALO_$(STF_BLOCK)),$(STF_HALO_$(STF_UNIT)),5 5)
export MACRO_ROWS_HALO_X = 2
export MACRO_ROWS_HALO_Y = 2

# Pins: none on the stretch of a die edge that a macro's pin side faces (within
# STF_PIN_KEEPOUT um; syn/pnr_pins.tcl adds those -exclude regions after macro placement)
export PLACE_PINS_ARGS     = -min_distance 2 -min_distance_in_tracks -corner_avoidance 2
# stf_rd: its macros sit 9 um in from the left and right edges with their pins outward,
# and the 30 um keepout left only the top and bottom edges (4,342 slots for 4,347 bits,
# PPL-0024); a 5 um keepout leaves that channel to the router, which crosses the macros
# on M5-M7 (the fakeregfiles block M1-M4 only).
STF_PIN_KEEPOUT_stf_rd = 5
export STF_PIN_KEEPOUT     = $(or $(STF_PIN_KEEPOUT_$(STF_UNIT)),30)
export PRE_IO_PLACEMENT_TCL = $(STF_ROOT)/syn/pnr_pins.tcl

# Clock tree: macro clock pins clustered like flops (up to 30 within 50 um) so that the
# macro tree gets buffer levels of its own. On stf_lnk the stock settings left ~655 ps
# between the macro and flop trees and its hold paths into the macros failed; whether
# this closes it is not yet run (-balance_levels is obsolete in this OpenROAD).
# stf_fcm: its 12 macro clock pins in groups of up to 30 crashed CTS (index out of range
# in SinkClustering::findBestMatching); groups of up to 12 run. stf_buf_bank's 16 crashed
# the same way: groups of up to 16. So did stf_mcr_rc_tbl0's and _tbl1's eight: groups of
# up to eight, and the stf_csr sub-blocks' groups are their macro counts from the start.
STF_MACRO_CLUSTER_stf_fcm = 12
STF_MACRO_CLUSTER_stf_buf_bank = 16
STF_MACRO_CLUSTER_stf_mcr_rc_tbl0 = 8
STF_MACRO_CLUSTER_stf_mcr_rc_tbl1 = 8
$(foreach b,stf_csr_ctr_eq0 stf_csr_ctr_eq1,$(eval STF_MACRO_CLUSTER_$(b) = 4))
$(foreach b,stf_csr_ctr_fq0 stf_csr_ctr_fq1 stf_csr_cq,$(eval STF_MACRO_CLUSTER_$(b) = 5))
STF_MACRO_CLUSTER_stf_csr_pfc = 2
# stf_mcr_glue: 22 macro clock pins (13 RAM macros, the two release-table abstracts) in
# groups of up to 30 crashed CTS the same way; groups of up to 15 run
STF_MACRO_CLUSTER_stf_mcr_glue = 15
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
                  -macro_clustering_size $(or $(STF_MACRO_CLUSTER_$(STF_BLOCK)),$(STF_MACRO_CLUSTER_$(STF_UNIT)),30) \
                  -macro_clustering_max_diameter 50
# Repair hold and setup with a margin for the change from estimated to routed wires
export HOLD_SLACK_MARGIN  = 20
export SETUP_SLACK_MARGIN = 20

# Per-corner slack after each step (and unrouted nets after detailed routing)
STF_CORNERS_TCL          = $(STF_ROOT)/syn/pnr_corners.tcl
export POST_FLOORPLAN_TCL    = $(STF_CORNERS_TCL)
export POST_DETAIL_PLACE_TCL = $(STF_CORNERS_TCL)
export POST_CTS_TCL          = $(STF_CORNERS_TCL)
export POST_GLOBAL_ROUTE_TCL = $(STF_CORNERS_TCL)
export POST_DETAIL_ROUTE_TCL = $(STF_CORNERS_TCL)
export POST_FINAL_REPORT_TCL = $(STF_CORNERS_TCL)

# Glue blocks: each sub-block is a macro read from the abstract of its own layout run (LEF
# and a timing model per corner, named after the block), which syn/pnr_run.py writes to
# STF_ABSTRACT_DIR for the blocks of STF_GLUE_MACROS (the black boxes of the glue netlist).
# The sub-blocks' grids bring their power pins up on M6: syn/pnr_glue_pdn.tcl adds M7
# straps over them.
ifneq ($(filter $(STF_BLOCK),$(STF_GLUE_BLOCKS)),)
ADDITIONAL_LEFS += $(foreach b,$(STF_GLUE_MACROS),$(STF_ABSTRACT_DIR)/$(b).lef)
WC_LIB_FILES    += $(foreach b,$(STF_GLUE_MACROS),$(STF_ABSTRACT_DIR)/$(b)_WC.lib)
BC_LIB_FILES    += $(foreach b,$(STF_GLUE_MACROS),$(STF_ABSTRACT_DIR)/$(b)_BC.lib)
LIB_FILES       += $(foreach b,$(STF_GLUE_MACROS),$(STF_ABSTRACT_DIR)/$(b)_WC.lib)
PDN_TCL          = $(STF_ROOT)/syn/pnr_glue_pdn.tcl
endif

# Routing on M2-M7 (M1 is the cells' own; setRC.tcl has no model above M7); the clock
# on M4 and above. The fakerams block M1-M4, so only the upper layers cross them.
export MIN_ROUTING_LAYER     = M2
export MAX_ROUTING_LAYER     = M7
export MIN_CLK_ROUTING_LAYER = M4
endif
