rtl/chk/hgm_handshake_chk.sv
rtl/chk/hgm_fifo_chk.sv
rtl/chk/hgm_skid_chk.sv
rtl/chk/hgm_fma32_chk.sv
rtl/chk/hgm_dequant_chk.sv
rtl/chk/hgm_reduce_chk.sv
rtl/chk/hgm_align_conv_chk.sv
rtl/chk/hgm_out_writer_chk.sv
rtl/chk/hgm_fault_mgr_chk.sv
rtl/chk/hgm_csr_stream_chk.sv
rtl/chk/hgm_csr_faults_chk.sv
rtl/chk/hgm_csr_fifo_chk.sv
rtl/chk/hgm_csr_store_chk.sv
rtl/chk/hgm_csr_beats_chk.sv
rtl/chk/hgm_return_buf_chk.sv
rtl/chk/hgm_gather_issue_chk.sv
rtl/chk/hgm_regs_chk.sv
rtl/chk/hgm_desc_fetch_chk.sv
rtl/chk/hgm_mem_port_chk.sv
rtl/chk/hgm_fair_arb_chk.sv
rtl/chk/hgm_fair_arb_take_chk.sv
rtl/chk/hgm_fair_arb_slot_chk.sv
