-f rtl/hgm.f
rtl/ret/hgm_ret_ids.sv
rtl/hgm_return_buf.sv
rtl/chk/hgm_return_buf_chk.sv
dv/unit/return_buf/tb_return_buf.sv
--top-module tb_return_buf
