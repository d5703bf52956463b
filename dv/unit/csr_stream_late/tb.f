--top-module tb_csr_stream_late
-GNQ=16
-GNC=64
-f rtl/hgm.f
-f rtl/csr.f
rtl/chk/hgm_csr_stream_chk.sv
rtl/chk/hgm_csr_faults_chk.sv
rtl/chk/hgm_csr_fifo_chk.sv
rtl/chk/hgm_csr_store_chk.sv
rtl/chk/hgm_csr_beats_chk.sv
dv/unit/csr_stream/tb_csr_stream.sv
dv/unit/csr_stream_late/tb_csr_stream_late.sv
