// Lint waivers for the Verilator -Wall run. Every waiver carries its reason.
//
// UNUSEDPARAM in stf_pkg: the package's helper constants and reset defaults are used
// by some units only; an unused package item is not a defect.
//
// UNUSEDPARAM on stf_ram_tp's FLOP_MAX_BITS: it chooses flops or macros in the synthesis
// view only; the simulation model is the same for both.
//
// SYMRSVDWORD on 'queue': it names the queue field of the package records; the tool
// reserves the word for its generated C++ and renames it. No hardware effect.
`verilator_config
lint_off -rule UNUSEDPARAM -file "*/rtl/common/stf_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/stf_ram_tp.sv" -match "*FLOP_MAX_BITS*"
lint_off -rule SYMRSVDWORD -file "*" -match "*'queue'*"
