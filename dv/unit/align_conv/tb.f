-f rtl/hgm.f
-f rtl/dp.f
rtl/chk/hgm_handshake_chk.sv
rtl/chk/hgm_fma32_chk.sv
rtl/chk/hgm_align_conv_chk.sv
dv/unit/align_conv/tb_align_conv.sv
--top-module tb_align_conv
