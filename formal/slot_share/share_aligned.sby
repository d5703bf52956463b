# Shares with the weight sum in the same cycle, taking the visit lemmas as proved
[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang --top hgm_arb_slot_share_formal -G SUM_LAG=0 -G MAX_WEIGHT=3 hgm_pkg.sv hgm_arb_slot_share.sv hgm_arb_slot_share_formal.sv
prep -top hgm_arb_slot_share_formal
chformal -assert -remove t:$check n:*a_share_* n:*a_visit_* %u %d
chformal -assert2assume n:*a_visit_*

[files]
../../rtl/hgm_pkg.sv
../../rtl/arb/hgm_arb_slot_share.sv
hgm_arb_slot_share_formal.sv
