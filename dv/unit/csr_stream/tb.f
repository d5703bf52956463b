-f rtl/hgm.f
-f rtl/csr.f
rtl/chk/hgm_csr_stream_chk.sv
dv/unit/csr_stream/tb_csr_stream.sv
--top-module tb_csr_stream
