-f rtl/hgm.f
rtl/ret/hgm_id_pool.sv
rtl/hgm_gather_issue.sv
rtl/chk/hgm_gather_issue_chk.sv
rtl/chk/hgm_skid_chk.sv
rtl/chk/hgm_fifo_chk.sv
dv/unit/gather_issue/tb_gather_issue.sv
--top-module tb_gather_issue
