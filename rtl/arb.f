rtl/arb/hgm_arb_offer.sv
rtl/arb/hgm_arb_drr.sv
rtl/arb/hgm_arb_waiters.sv
rtl/arb/hgm_arb_slot_share.sv
rtl/arb/hgm_arb_share.sv
rtl/arb/hgm_arb_claim.sv
rtl/arb/hgm_arb_block_search.sv
rtl/arb/hgm_arb_acc_alloc.sv
rtl/arb/hgm_arb_credit_scan.sv
rtl/hgm_fair_arb.sv
