-f rtl/hgm.f
rtl/hgm_mem_port.sv
rtl/chk/hgm_mem_port_chk.sv
dv/unit/mem_port/tb_mem_port.sv
--top-module tb_mem_port
