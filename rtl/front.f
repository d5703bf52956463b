rtl/hgm_regs.sv
rtl/hgm_desc_fetch.sv
rtl/hgm_mem_port.sv
