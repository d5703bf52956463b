# Slot limit against the share, the largest request and the free slots
[options]
mode prove
depth 20

[engines]
abc pdr

[script]
read_slang --top hgm_arb_slot_share_formal hgm_pkg.sv hgm_arb_slot_share.sv hgm_arb_slot_share_formal.sv
prep -top hgm_arb_slot_share_formal
chformal -assert -remove t:$check n:*a_limit_* %d

[files]
../../rtl/hgm_pkg.sv
../../rtl/arb/hgm_arb_slot_share.sv
hgm_arb_slot_share_formal.sv
