-f rtl/hgm.f
rtl/hgm_fault_mgr.sv
rtl/chk/hgm_fault_mgr_chk.sv
dv/unit/fault_mgr/tb_fault_mgr.sv
--top-module tb_fault_mgr
