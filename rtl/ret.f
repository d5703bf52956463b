rtl/hgm_gather_issue.sv
rtl/hgm_return_buf.sv
