rtl/ret/hgm_id_pool.sv
rtl/hgm_gather_issue.sv
rtl/ret/hgm_ret_ids.sv
rtl/hgm_return_buf.sv
