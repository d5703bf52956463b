rtl/out/hgm_out_pkg.sv
rtl/out/hgm_out_recip.sv
rtl/out/hgm_out_fmul.sv
rtl/out/hgm_out_format.sv
rtl/out/hgm_out_queue.sv
rtl/out/hgm_out_prep.sv
rtl/out/hgm_out_beats.sv
rtl/out/hgm_out_aw.sv
rtl/out/hgm_out_jobs.sv
rtl/out/hgm_out_record.sv
rtl/out/hgm_out_tags.sv
rtl/hgm_out_writer.sv
rtl/hgm_fault_mgr.sv
