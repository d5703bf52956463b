-f rtl/hgm.f
-f rtl/dp.f
rtl/chk/hgm_fma32_chk.sv
dv/unit/fma32/tb_fma32.sv
--top-module tb_fma32
