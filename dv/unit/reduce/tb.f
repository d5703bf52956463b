-f rtl/hgm.f
-f rtl/dp.f
rtl/chk/hgm_handshake_chk.sv
rtl/chk/hgm_fma32_chk.sv
rtl/chk/hgm_reduce_chk.sv
dv/unit/reduce/tb_reduce.sv
--top-module tb_reduce
