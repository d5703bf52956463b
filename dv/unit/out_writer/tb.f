-f rtl/hgm.f
-f rtl/out.f
rtl/chk/hgm_out_writer_chk.sv
dv/unit/out_writer/tb_out_writer.sv
--top-module tb_out_writer
