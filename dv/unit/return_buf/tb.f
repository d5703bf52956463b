-f rtl/hgm.f
rtl/ret/hgm_ret_ids.sv
rtl/hgm_return_buf.sv
dv/unit/return_buf/tb_return_buf.sv
--top-module tb_return_buf
