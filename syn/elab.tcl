# Elaboration check: read the whole design with slang, flatten, report problems.
# Environment: STF_FLIST (file list), STF_OUT (report folder). Run from the repo root.
# read_slang defines SYNTHESIS, so this is the synthesis view: RAM wrappers on the macro
# black boxes of syn/stf_syn.f.
set out $::env(STF_OUT)
yosys read_slang -f $::env(STF_FLIST) -f syn/stf_syn.f --top stf_top
yosys hierarchy -check -top stf_top
yosys proc
yosys flatten
yosys opt_clean
yosys tee -q -o $out/check.log check
yosys tee -q -o $out/latch.log select -count t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH_* t:\$_DLATCHSR_*
yosys write_rtlil $out/stf_top.il
