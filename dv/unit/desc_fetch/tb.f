-f rtl/hgm.f
rtl/hgm_desc_fetch.sv
rtl/front/hgm_desc_check.sv
rtl/chk/hgm_desc_fetch_chk.sv
dv/unit/desc_fetch/desc_map.cpp
dv/unit/desc_fetch/tb_desc_fetch.sv
--top-module tb_desc_fetch
