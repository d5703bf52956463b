# One step of a share for any weights
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top hgm_arb_slot_share_formal hgm_pkg.sv hgm_arb_slot_share.sv hgm_arb_slot_share_formal.sv
prep -top hgm_arb_slot_share_formal
chformal -assert -remove t:$check n:*a_step_* %d

[files]
../../rtl/hgm_pkg.sv
../../rtl/arb/hgm_arb_slot_share.sv
hgm_arb_slot_share_formal.sv
