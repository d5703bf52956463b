[options]
mode prove

[engines]
abc pdr

[script]
read_slang hgm_arb_drr.sv hgm_arb_drr_bound.sv --top hgm_arb_drr_bound
prep -top hgm_arb_drr_bound

[files]
../../rtl/arb/hgm_arb_drr.sv
hgm_arb_drr_bound.sv
