# Rotation and visit count of the harness, weight sum in the same cycle
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top hgm_arb_slot_share_formal -G SUM_LAG=0 hgm_pkg.sv hgm_arb_slot_share.sv hgm_arb_slot_share_formal.sv
prep -top hgm_arb_slot_share_formal
chformal -assert -remove t:$check n:*a_visit_* %d

[files]
../../rtl/hgm_pkg.sv
../../rtl/arb/hgm_arb_slot_share.sv
hgm_arb_slot_share_formal.sv
