// Lint waivers for the Verilator -Wall run. Every waiver carries its reason.
//
// UNUSEDPARAM in stf_pkg: the package's helper constants and reset defaults are used
// by some units only; an unused package item is not a defect.
//
// SYMRSVDWORD on 'queue': it names the queue field of the package records; the tool
// reserves the word for its generated C++ and renames it. No hardware effect.
`verilator_config
lint_off -rule UNUSEDPARAM -file "*/rtl/common/stf_pkg.sv"
lint_off -rule SYMRSVDWORD -file "*" -match "*'queue'*"
