# Stonefish-TM: lint, test and elaboration of every shipped build.
BUILDS      := default reduced mixed_a mixed_b
UNITS       := stf_fcm stf_qm stf_cng_wred stf_sch_shp stf_csr_stats stf_ing stf_mcr_rc
JOBS        ?= $(shell nproc)
VERILATOR   ?= verilator
COPT        ?= -O1
# Verilator's slow code (constructors, initial and settle, coverage set-up) runs once
COPT_SLOW   ?= -O0
VJOBS       ?= 4
# VGROUPS=n joins the generated files into about n groups (large files stay alone), 0
# compiles each alone; unset, into --build-jobs groups (the mutants' copies: 8, run_mutants.py)
VGROUPS     ?=
VFLAGS      := --assert --timing -Wno-fatal --x-assign unique --x-initial unique \
               -MAKEFLAGS "OPT_FAST=$(COPT) OPT_SLOW=$(COPT_SLOW) OPT_GLOBAL=$(COPT)" \
               --build-jobs $(VJOBS) $(if $(VGROUPS),--output-groups $(VGROUPS))
B           := build

# Compiler cache for every Verilator build when ccache is installed (.ci/run installs it):
# one cache in the tree's build folder, paths relative to the tree, so the mutants' copies
# (make -C <copy>, environment inherited) share the objects their fault leaves unchanged
ifeq ($(origin OBJCACHE),undefined)
OBJCACHE       := $(if $(shell command -v ccache),ccache)
endif
CCACHE_DIR     ?= $(abspath $(B))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
# Verilator's precompiled header is rewritten by each build: without these ccache misses
# every object that includes it (the header's own compile is then cached, byte for byte)
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR CCACHE_SLOPPINESS

.PHONY: all lint test elab mutants clean sim soak coverage formal synth synth-timing synth-unit \
        pnr pnr-sta pnr-report gls gls-netlist gls-smoke gls-reset gls-unit
all: lint test elab

# ---- lint: Verilator -Wall and slang on each build --------------------------
lint: $(addprefix lint-,$(BUILDS))
lint-%:
	@mkdir -p $(B)/lint
	$(VERILATOR) --lint-only -Wall lint/verilator_waivers.vlt -f rtl/stf_$*.f --top-module stf_top
	slang -f rtl/stf_$*.f --top stf_top > $(B)/lint/slang_$*.log 2>&1; \
	  status=$$?; cat $(B)/lint/slang_$*.log; \
	  test $$status -eq 0 && grep -q '^Build succeeded: 0 errors, 0 warnings$$' $(B)/lint/slang_$*.log
	slang -DSYNTHESIS -f rtl/stf_$*.f -f syn/stf_syn.f --top stf_top > $(B)/lint/slang_syn_$*.log 2>&1; \
	  status=$$?; cat $(B)/lint/slang_syn_$*.log; \
	  test $$status -eq 0 && grep -q '^Build succeeded: 0 errors, 0 warnings$$' $(B)/lint/slang_syn_$*.log

# ---- elab: Yosys (read_slang) reads the whole design per build -------------
elab: $(addprefix elab-,$(BUILDS))
elab-%:
	@mkdir -p $(B)/elab/$*
	STF_FLIST=rtl/stf_$*.f STF_OUT=$(B)/elab/$* yosys -q -c syn/elab.tcl > $(B)/elab/$*/yosys.log 2>&1 \
	  || { tail -20 $(B)/elab/$*/yosys.log; exit 1; }
	python3 syn/elab_check.py $(B)/elab/$*

# ---- test: unit and top-level tests from dv/tests/tests.list ----------------
TB_BINS   := $(foreach b,$(BUILDS),$(B)/dv/$(b)/Vtb_top)
UNIT_BINS := $(foreach u,$(UNITS) stf_csr,$(B)/unit/$(u)/Vtb)

RTL_SRC := $(wildcard rtl/*.sv rtl/*.f rtl/common/*.sv rtl/units/*.sv)
DV_SRC  := $(wildcard dv/dv_files.f dv/tb/*.sv dv/env/*.sv dv/env/*.svh)

# The top-level benches carry line, branch and cover-point coverage (stf_cover.sv bound in),
# so one pass of the suite serves test and coverage; TB_COV=0 builds them plain
TB_COV    ?= 1
TB_FLAGS   = $(VFLAGS) \
             $(if $(filter 1,$(TB_COV)),--coverage-line --coverage-user dv/coverage/scope.vlt)
TB_EXTRA   = $(if $(filter 1,$(TB_COV)),dv/tb/stf_cover.sv)
COV       := $(B)/cov

$(B)/dv/%/Vtb_top: $(RTL_SRC) $(DV_SRC) dv/tb/stf_cover.sv dv/coverage/scope.vlt
	@mkdir -p $(B)/dv/$*
	$(VERILATOR) --binary $(TB_FLAGS) -f rtl/stf_$*.f -f dv/dv_files.f $(TB_EXTRA) --top-module tb_top \
	  -Mdir $(B)/dv/$* -o Vtb_top > $(B)/dv/$*.build.log 2>&1 || { tail -30 $(B)/dv/$*.build.log; exit 1; }

$(B)/unit/stf_csr/Vtb: $(RTL_SRC) dv/unit/stf_csr/tb_stf_csr.cpp sw/stf_regs.h
	@mkdir -p $(B)/unit/stf_csr
	$(VERILATOR) --cc --exe --build $(VFLAGS) -CFLAGS -I$(CURDIR)/sw -f rtl/stf_default.f \
	  dv/unit/stf_csr/tb_stf_csr.cpp --top-module stf_csr -Mdir $(B)/unit/stf_csr -o Vtb \
	  > $(B)/unit/stf_csr.build.log 2>&1 || { tail -30 $(B)/unit/stf_csr.build.log; exit 1; }

$(B)/unit/%/Vtb: $(RTL_SRC) $(wildcard dv/unit/*/*.sv)
	@mkdir -p $(B)/unit/$*
	$(VERILATOR) --binary $(VFLAGS) -f rtl/stf_default.f dv/unit/$*/tb_$*.sv --top-module tb_$* \
	  -Mdir $(B)/unit/$* -o Vtb > $(B)/unit/$*.build.log 2>&1 || { tail -30 $(B)/unit/$*.build.log; exit 1; }

test: $(TB_BINS) $(UNIT_BINS)
	rm -rf $(COV)/dat
	@mkdir -p $(COV)/dat
	python3 dv/run_tests.py --list dv/tests/tests.list --build-dir $(B) --jobs $(JOBS) --timeout 1800 \
	  --coverage-dir $(COV)/dat

# ---- mutants: the one-line faults of dv/mutants/mutants.tsv, each in a copy --------
# Each test also runs on the binaries above; each mutant's copy is built plain at -O0,
# the copies sharing one compiler cache; the equivalent ones are proved by eqy instead.
MUT_JOBS ?= 3
mutants: $(TB_BINS) $(UNIT_BINS)
	python3 dv/mutants/run_mutants.py --build-dir $(B) --jobs $(MUT_JOBS) --build-jobs 3

# ---- coverage: line, branch and cover points of make test's top-level runs -------------
# Fails on coverage under target or an unhit cover point (make test fails on a failed test)
coverage: test
	python3 dv/coverage/cov_report.py --dat-dir $(COV)/dat --out $(COV) \
	  --exclusions dv/coverage/exclusions --known-unhit dv/coverage/known_unhit \
	  --cover-src dv/tb/stf_cover.sv --builds $(BUILDS)

# Fresh soak seeds: make soak N=20 [BUILD=reduced] [SOAK_BASE=n]; every build unless BUILD is
# given, seeds from a date-based base unless SOAK_BASE is
N          ?= 10
SOAK_BASE  ?=
SOAK_BLDS   = $(if $(filter command line environment,$(origin BUILD)),$(BUILD),$(BUILDS))
soak: $(foreach b,$(SOAK_BLDS),$(B)/dv/$(b)/Vtb_top)
	python3 dv/run_tests.py --list dv/tests/tests.list --build-dir $(B) --jobs $(JOBS) \
	  --timeout 1800 --soak $(N) --soak-builds "$(SOAK_BLDS)" $(if $(SOAK_BASE),--soak-base $(SOAK_BASE))

# One top-level test on the default build: make sim TEST=unicast_all SEED=1
TEST ?= unicast_all
SEED ?= 1
sim: $(B)/dv/default/Vtb_top
	$(B)/dv/default/Vtb_top +TEST=$(TEST) +SEED=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

# ---- formal: SymbiYosys on the free list and refcounts at small sizes, and the same
# properties under Verilator (formal/README.rst)
formal:
	python3 formal/run_formal.py --build-dir $(B)/formal --jobs 6

# ---- synth: OpenROAD flow synthesis (Yosys, slang) and slow-corner timing (OpenSTA) --
# make synth [BUILD=reduced] [SYN_JOBS=n]: each unit through the flow's synthesis step,
# then stf_top with the units as black boxes, one netlist, timing at WC and BC
# (build/synth/<build>).
# SYN_ONLY="stf_adm stf_qm" reruns those units and reuses the other units' netlists.
BUILD     ?= default
SYN_JOBS  ?= 3
SYN_ONLY  ?=
FLOW_HOME ?= /opt/orfs/flow
SYN_DIR   := $(B)/synth/$(BUILD)
ORFS      := $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             STF_BUILD=$(BUILD) WORK_HOME=$(CURDIR)/$(SYN_DIR)/vars

synth:
	@mkdir -p $(SYN_DIR)/timing
	rm -f $(SYN_DIR)/timing/*
	start=$$(date +%s); \
	STF_SYN_ONLY="$(SYN_ONLY)" python3 syn/synth_units.py $(BUILD) $(SYN_DIR) $(SYN_JOBS) && \
	echo $$(( $$(date +%s) - start )) > $(SYN_DIR)/timing/synth_seconds
	$(MAKE) --no-print-directory synth-timing BUILD=$(BUILD)

# Timing and report of the netlist that make synth left (also after a change of the SDC)
synth-timing:
	@test -f $(SYN_DIR)/stf_$(BUILD).v || { echo "no netlist: run make synth BUILD=$(BUILD)"; exit 1; }
	@mkdir -p $(SYN_DIR)/timing
	start=$$(date +%s); \
	flow_var() { $(ORFS) print-$$1 | sed -n "s/^$$1: //p"; }; \
	libs="$$(flow_var WC_LIB_FILES)"; \
	echo "$$libs" > $(SYN_DIR)/timing/libs; \
	STF_NETLIST=$(SYN_DIR)/stf_$(BUILD).v STF_RPT=$(SYN_DIR)/timing STF_LIBS="$$libs" \
	  STF_BC_LIBS="$$(flow_var BC_LIB_FILES)" \
	  STF_SDC=syn/constraints.sdc \
	  STF_LEFS="$$(flow_var TECH_LEF) $$(flow_var SC_LEF) $$(flow_var ADDITIONAL_LEFS)" \
	  STF_DONT_USE="$$(flow_var DONT_USE_CELLS)" \
	  openroad -no_init -threads 3 -exit syn/sta.tcl > $(SYN_DIR)/timing/sta.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/timing/sta.log; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(SYN_DIR)/timing/timing_seconds
	python3 syn/synth_report.py $(SYN_DIR) $(BUILD)

# One unit alone: make synth-unit UNIT=stf_csr [BUILD=reduced] [PIPE=n for stf_ing, stf_sch,
# stf_rd]; the same synthesis step and timing, the unit as top (build/synth/<build>/unit/<unit>)
UNIT     ?= stf_csr
PIPE     ?=
UNIT_DIR := $(SYN_DIR)/unit/$(UNIT)$(if $(PIPE),_p$(PIPE))
synth-unit:
	@mkdir -p $(UNIT_DIR)/timing
	rm -f $(UNIT_DIR)/timing/* $(UNIT_DIR)/$(UNIT).v $(UNIT_DIR)/$(UNIT)_glue*.v
	start=$$(date +%s); \
	python3 syn/synth_units.py $(BUILD) $(UNIT_DIR) 1 $(UNIT) $(PIPE) && \
	echo $$(( $$(date +%s) - start )) > $(UNIT_DIR)/timing/synth_seconds
	start=$$(date +%s); \
	flow_var() { $(ORFS) print-$$1 | sed -n "s/^$$1: //p"; }; \
	libs="$$(flow_var WC_LIB_FILES)"; \
	echo "$$libs" > $(UNIT_DIR)/timing/libs; \
	STF_TOP=$(UNIT) STF_NETLIST=$(UNIT_DIR)/$(UNIT).v STF_RPT=$(UNIT_DIR)/timing STF_LIBS="$$libs" \
	  STF_BC_LIBS="$$(flow_var BC_LIB_FILES)" \
	  STF_SDC=syn/constraints.sdc \
	  STF_LEFS="$$(flow_var TECH_LEF) $$(flow_var SC_LEF) $$(flow_var ADDITIONAL_LEFS)" \
	  STF_DONT_USE="$$(flow_var DONT_USE_CELLS)" \
	  openroad -no_init -threads 2 -exit syn/sta.tcl > $(UNIT_DIR)/timing/sta.log 2>&1 \
	  || { tail -30 $(UNIT_DIR)/timing/sta.log; exit 1; }; \
	echo $$(( $$(date +%s) - start )) > $(UNIT_DIR)/timing/timing_seconds
	python3 syn/synth_report.py $(UNIT_DIR) $(BUILD) $(UNIT) > $(UNIT_DIR)/report.txt; \
	  status=$$?; cat $(UNIT_DIR)/report.txt; exit $$status

# ---- pnr: OpenROAD flow layout, block by block (doc/layout.rst) ------------------------
# make pnr [BUILD=reduced] [BLOCK="stf_cng stf_ing_p0"]: each block from the netlist of
# make synth (SYN_DIR) through floorplan, placement, CTS, routing and the final report
# (build/pnr/<build>/<block>); PNR_JOBS runs side by side while memory allows, each run on
# PNR_CORES threads and capped at PNR_MEM_MB of address space, stopped (and resumed later)
# while less than PNR_MIN_FREE_MB is free on the machine; PNR_STAGE=floorplan, pins,
# place, cts, grt or route stops after that stage (the report then fails for the rest).
BLOCK       ?=
PNR_JOBS    ?= 1
PNR_CORES   ?= 2
PNR_MEM_MB  ?= 8000
PNR_MIN_FREE_MB ?= 3000
PNR_STAGE   ?= final
PNR_DIR     := $(B)/pnr/$(BUILD)
pnr:
	python3 syn/pnr_run.py $(BUILD) $(SYN_DIR) $(PNR_DIR) --blocks "$(BLOCK)" \
	  --jobs $(PNR_JOBS) --cores $(PNR_CORES) --mem-mb $(PNR_MEM_MB) \
	  --min-free-mb $(PNR_MIN_FREE_MB) --stage $(PNR_STAGE); \
	  run=$$?; \
	  $(MAKE) --no-print-directory pnr-report BUILD=$(BUILD) BLOCK="$(BLOCK)"; report=$$?; \
	  test $$run -eq 0 && test $$report -eq 0

# Each block's netlist under the block constraints before layout (syn/pnr_sta.py): WC and BC
# slack with an ideal clock, the worst paths; fails on negative setup slack
pnr-sta:
	@mkdir -p $(PNR_DIR)
	python3 syn/pnr_sta.py $(BUILD) $(SYN_DIR) $(PNR_DIR)/sta --blocks "$(BLOCK)" \
	  --jobs $(SYN_JOBS) > $(PNR_DIR)/sta.txt; status=$$?; cat $(PNR_DIR)/sta.txt; exit $$status

# The table of the runs that make pnr left
pnr-report:
	@mkdir -p $(PNR_DIR)
	python3 syn/pnr_report.py $(BUILD) $(PNR_DIR) $(BLOCK) > $(PNR_DIR)/report.txt; \
	  status=$$?; cat $(PNR_DIR)/report.txt; exit $$status

# ---- gls: gate-level simulation of make synth's netlist (outside CI) ---------------------
# make gls [GLS_BUILD=reduced]: the joined netlist of make synth (GLS_SYN_DIR) with the
# platform's standard-cell models and the macro models of dv/gls (build/gls/<build>):
# gls-smoke runs one top-level test (GLS_TEST, GLS_SEED) under Verilator; gls-reset starts
# the netlist from X under Icarus and fails on an unknown control output after reset.
# The rewrite and each build and run are capped at GLS_MEM_MB of address space (a process
# past it fails).
GLS_BUILD   ?= reduced
GLS_SYN_DIR ?= $(B)/synth/$(GLS_BUILD)
GLS_NETLIST  = $(GLS_SYN_DIR)/stf_$(GLS_BUILD).v
GLS_TEST    ?= smoke
GLS_SEED    ?= 11
GLS_MEM_MB  ?= 8000
GLS_DIR      = $(B)/gls/$(GLS_BUILD)
GLS_DEFINES  = $(shell sed -n 's|^\(+define+[^ ]*\).*|\1|p' rtl/stf_$(GLS_BUILD).f)
CELL_SIM    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_COMB     = $(addprefix $(CELL_SIM)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
               OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v)
GLS_MODELS   = dv/gls/stf_gls_ram_sp.sv dv/gls/stf_gls_ram_rf.sv $(GLS_DIR)/macros/*.sv
GLS_CAP      = prlimit --as=$$(( $(GLS_MEM_MB) * 1048576 ))
TIME        := /usr/bin/time -f "%e s wall, %U s user, %S s sys, %M KB peak"
# Verilator carries every cell instance's ports and primitives (22 KB a cell on stf_cng)
# and inlines the flops in a time that grows faster than their count; it has no UDPs either.
# The smoke build takes the netlist rewritten instead (dv/gls/cell_assigns.py, 8.6 KB a cell):
# an assign per combinational cell output, a reg and an always block per flop, each kind
# checked against the platform's model by gls-netlist. Verilator ends before the C++ is
# built (it would hold its memory through the compile), which runs in GLS_GROUPS files of
# about equal size (Verilator's default of two a job takes 2.4 GB a compiler), at -O0: it
# compiles in less CPU and memory than -O1 (make gls-unit; Layout, Gate-level simulation).
GLS_GROUPS  ?= 16
GLS_VFLAGS   = --cc --exe --main --timing --assert -Wno-fatal --x-assign unique \
               --x-initial unique --output-groups $(GLS_GROUPS)

gls: gls-smoke gls-reset

gls-netlist:
	@test -f $(GLS_NETLIST) || { echo "gls: no netlist $(GLS_NETLIST) (make synth BUILD=$(GLS_BUILD))"; exit 1; }
	@mkdir -p $(GLS_DIR)
	python3 dv/gls/macro_models.py $(GLS_DIR)/macros
	$(TIME) -o $(GLS_DIR)/netlist.time $(GLS_CAP) python3 dv/gls/cell_assigns.py $(GLS_NETLIST) \
	  $(GLS_DIR)/stf_$(GLS_BUILD)_assigns.v $(GLS_DIR)/cell_check.v $(GLS_COMB)
	@cat $(GLS_DIR)/netlist.time
	iverilog -g2012 -s tb_cell_check -o $(GLS_DIR)/cell_check.vvp $(GLS_DIR)/cell_check.v $(GLS_COMB) \
	  $(CELL_SIM)/asap7sc7p5t_SEQ_RVT_TT_220101.v > $(GLS_DIR)/cell_check_build.log 2>&1 \
	  || { tail -30 $(GLS_DIR)/cell_check_build.log; exit 1; }
	vvp -n $(GLS_DIR)/cell_check.vvp > $(GLS_DIR)/cell_check.log 2>&1; status=$$?; \
	  grep 'CELL ' $(GLS_DIR)/cell_check.log | tail -5; \
	  test $$status -eq 0 && grep -q '^CELL CHECK PASS' $(GLS_DIR)/cell_check.log

gls-smoke: gls-netlist
	$(TIME) -o $(GLS_DIR)/smoke_verilate.time $(GLS_CAP) \
	  $(VERILATOR) $(GLS_VFLAGS) --timescale-override 1ps/1ps $(GLS_DEFINES) \
	  rtl/common/stf_pkg.sv $(GLS_DIR)/stf_$(GLS_BUILD)_assigns.v $(GLS_MODELS) \
	  -f dv/dv_files.f --top-module tb_top -Mdir $(GLS_DIR)/vl -o Vtb_gls \
	  > $(GLS_DIR)/smoke_build.log 2>&1 || { tail -30 $(GLS_DIR)/smoke_build.log; exit 1; }
	$(TIME) -o $(GLS_DIR)/smoke_cxx.time $(GLS_CAP) $(MAKE) -C $(GLS_DIR)/vl -f Vtb_top.mk \
	  -j $(VJOBS) OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
	  >> $(GLS_DIR)/smoke_build.log 2>&1 || { tail -30 $(GLS_DIR)/smoke_build.log; exit 1; }
	@echo "verilate: $$(cat $(GLS_DIR)/smoke_verilate.time)"; echo "C++: $$(cat $(GLS_DIR)/smoke_cxx.time)"
	$(TIME) -o $(GLS_DIR)/smoke.time $(GLS_CAP) $(GLS_DIR)/vl/Vtb_gls +TEST=$(GLS_TEST) \
	  +SEED=$(GLS_SEED) +verilator+rand+reset+2 +verilator+seed+$(GLS_SEED) \
	  > $(GLS_DIR)/smoke.log 2>&1; \
	  status=$$?; tail -5 $(GLS_DIR)/smoke.log; cat $(GLS_DIR)/smoke.time; \
	  test $$status -eq 0 && grep -q "^TEST PASS $(GLS_TEST)" $(GLS_DIR)/smoke.log && \
	  ! grep -Eq "%Error|Assertion failed|TEST FAIL|%Fatal" $(GLS_DIR)/smoke.log

# One unit's netlist (make synth-unit UNIT=.. BUILD=..) through the smoke build's Verilator
# and C++ steps alone, timed, to measure the cost a cell: GLS_FORM=cells takes the netlist
# as synthesized with the platform's cell models (Verilator flop models: the flow's dff.v
# and dv/gls/asap7_dffhqx4.sv) instead of the rewrite; GLS_COPT sets the C++ optimization
GLS_FORM    ?= assigns
GLS_COPT    ?= -O0
GLS_UNIT_NET = $(UNIT_DIR)/$(UNIT).v
GLS_UNIT_DIR = $(B)/gls/unit/$(UNIT)_$(GLS_FORM)$(GLS_COPT)
gls-unit:
	@test -f $(GLS_UNIT_NET) || \
	  { echo "gls-unit: no netlist $(GLS_UNIT_NET) (make synth-unit UNIT=$(UNIT) BUILD=$(BUILD))"; exit 1; }
	rm -rf $(GLS_UNIT_DIR) && mkdir -p $(GLS_UNIT_DIR)
	python3 dv/gls/macro_models.py $(GLS_UNIT_DIR)/macros
	$(if $(filter assigns,$(GLS_FORM)),$(GLS_CAP) python3 dv/gls/cell_assigns.py $(GLS_UNIT_NET) \
	  $(GLS_UNIT_DIR)/$(UNIT)_assigns.v $(GLS_UNIT_DIR)/cell_check.v $(GLS_COMB))
	$(TIME) -o $(GLS_UNIT_DIR)/verilate.time $(GLS_CAP) $(VERILATOR) --cc --timing -Wno-fatal \
	  --x-assign unique --x-initial unique --timescale-override 1ps/1ps \
	  $(if $(filter assigns,$(GLS_FORM)),$(GLS_UNIT_DIR)/$(UNIT)_assigns.v,$(GLS_UNIT_NET) $(GLS_COMB) \
	  $(CELL_SIM)/dff.v dv/gls/asap7_dffhqx4.sv $(CELL_SIM)/empty.v) dv/gls/stf_gls_ram_sp.sv \
	  dv/gls/stf_gls_ram_rf.sv $(GLS_UNIT_DIR)/macros/*.sv --top-module $(UNIT) \
	  -Mdir $(GLS_UNIT_DIR)/vl > $(GLS_UNIT_DIR)/verilate.log 2>&1 \
	  || { tail -30 $(GLS_UNIT_DIR)/verilate.log; exit 1; }
	$(TIME) -o $(GLS_UNIT_DIR)/cxx.time $(GLS_CAP) $(MAKE) -s -C $(GLS_UNIT_DIR)/vl -f V$(UNIT).mk \
	  -j $(VJOBS) OPT_FAST=$(GLS_COPT) OPT_SLOW=-O0 OPT_GLOBAL=$(GLS_COPT) V$(UNIT)__ALL.a \
	  > $(GLS_UNIT_DIR)/cxx.log 2>&1 || { tail -30 $(GLS_UNIT_DIR)/cxx.log; exit 1; }
	@echo "$(UNIT) $(GLS_FORM) $(GLS_COPT): $$(grep -cE '^  [A-Za-z0-9]+_ASAP7_75t_R ' $(GLS_UNIT_NET)) cells"
	@echo "verilate: $$(cat $(GLS_UNIT_DIR)/verilate.time)"; echo "C++: $$(cat $(GLS_UNIT_DIR)/cxx.time)"

gls-reset: gls-netlist
	$(TIME) -o $(GLS_DIR)/reset_build.time $(GLS_CAP) \
	  iverilog -g2012 $(subst +define+,-D,$(GLS_DEFINES)) -s tb_gls_reset -o $(GLS_DIR)/reset.vvp \
	  rtl/common/stf_pkg.sv $(GLS_NETLIST) $(CELL_SIM)/asap7sc7p5t_*.v $(CELL_SIM)/empty.v \
	  $(GLS_MODELS) dv/gls/tb_gls_reset.sv > $(GLS_DIR)/reset_build.log 2>&1 \
	  || { tail -30 $(GLS_DIR)/reset_build.log; exit 1; }
	@cat $(GLS_DIR)/reset_build.time
	$(TIME) -o $(GLS_DIR)/reset.time $(GLS_CAP) vvp -n $(GLS_DIR)/reset.vvp > $(GLS_DIR)/reset.log 2>&1; \
	  status=$$?; tail -5 $(GLS_DIR)/reset.log; cat $(GLS_DIR)/reset.time; \
	  test $$status -eq 0 && grep -q "^GLS RESET PASS" $(GLS_DIR)/reset.log

clean:
	rm -rf $(B)
