rtl/hgm_pkg.sv
rtl/if/hgm_cfg_if.sv
rtl/if/hgm_status_if.sv
rtl/if/hgm_mem_rd_if.sv
rtl/if/hgm_mem_wr_if.sv
rtl/if/hgm_job_if.sv
rtl/if/hgm_req_if.sv
rtl/if/hgm_grant_if.sv
rtl/if/hgm_burst_if.sv
rtl/if/hgm_free_if.sv
rtl/if/hgm_beat_if.sv
rtl/if/hgm_vec_if.sv
rtl/if/hgm_empty_if.sv
rtl/if/hgm_fault_if.sv
rtl/if/hgm_abort_if.sv
rtl/if/hgm_record_if.sv
rtl/prim/hgm_ram_flops.sv
rtl/prim/hgm_ram_1r1w.sv
rtl/prim/hgm_fifo.sv
rtl/prim/hgm_skid.sv
