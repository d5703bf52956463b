-f rtl/hgm.f
-f rtl/arb.f
rtl/chk/hgm_fifo_chk.sv
rtl/chk/hgm_fair_arb_chk.sv
rtl/chk/hgm_fair_arb_take_chk.sv
rtl/chk/hgm_fair_arb_slot_chk.sv
+incdir+dv/unit/fair_arb
dv/unit/fair_arb/tb_fair_arb_env.sv
dv/unit/fair_arb/tb_fair_arb.sv
--top-module tb_fair_arb
