-f rtl/hgm.f
-f rtl/dp.f
rtl/chk/hgm_dequant_chk.sv
dv/unit/dequant/tb_dequant.sv
--top-module tb_dequant
