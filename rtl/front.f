rtl/hgm_regs.sv
rtl/hgm_desc_fetch.sv
rtl/front/hgm_desc_check.sv
rtl/hgm_mem_port.sv
