# m03: sum_valid_r resets to 1. Equivalent: held_alloc_r and held_sum_r reset to 0, so
# held_diff is 0 in the one cycle the two designs' sum_valid_r differ. Those three flops
# and held_diff are left unmatched so that one partition holds the reset cycle; the
# free-list banks and the ownership bitmap (not changed) are black boxes.
[gold]
read_slang -DSYNTHESIS -f @GOLD_F:reduced@ --top stf_fcm --blackboxed-module stf_fcm_bank --blackboxed-module stf_fcm_own
prep -top stf_fcm

[gate]
read_slang -DSYNTHESIS -f @GATE_F:reduced@ --top stf_fcm --blackboxed-module stf_fcm_bank --blackboxed-module stf_fcm_own
prep -top stf_fcm

[match *]
gold-nomatch sum_valid_r
gold-nomatch held_sum_r
gold-nomatch held_alloc_r
gold-nomatch held_diff
gate-nomatch sum_valid_r
gate-nomatch held_sum_r
gate-nomatch held_alloc_r
gate-nomatch held_diff

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
