-f rtl/hgm.f
rtl/hgm_regs.sv
rtl/chk/hgm_regs_chk.sv
dv/unit/regs/regs_map.cpp
dv/unit/regs/tb_regs.sv
--top-module tb_regs
