rtl/chk/hgm_handshake_chk.sv
rtl/chk/hgm_fifo_chk.sv
rtl/chk/hgm_skid_chk.sv
