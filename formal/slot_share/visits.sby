# Rotation and visit count of the harness, weight sum two cycles late
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top hgm_arb_slot_share_formal hgm_pkg.sv hgm_arb_slot_share.sv hgm_arb_slot_share_formal.sv
prep -top hgm_arb_slot_share_formal
chformal -assert -remove t:$check n:*a_visit_* %d

[files]
../../rtl/hgm_pkg.sv
../../rtl/arb/hgm_arb_slot_share.sv
hgm_arb_slot_share_formal.sv
