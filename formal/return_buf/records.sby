# Bounded model check, 14 cycles from reset
[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top hgm_return_buf_formal -G NUM_QUEUES=2 -G RB_SLOTS=8 -G NUM_TAGS=4 -G DATA_BITS=1 hgm_pkg.sv hgm_burst_if.sv hgm_beat_if.sv hgm_free_if.sv hgm_fault_if.sv hgm_abort_if.sv hgm_status_if.sv hgm_ram_flops.sv hgm_ram_1r1w.sv hgm_fifo.sv hgm_ret_ids.sv hgm_return_buf.sv hgm_return_buf_chk.sv hgm_return_buf_formal.sv
prep -top hgm_return_buf_formal
flatten
memory_map
opt -fast
setundef -zero -init
opt -full
chformal -assert -remove t:$check n:*.a_record_* %d
opt_clean

[files]
../../rtl/hgm_pkg.sv
../../rtl/if/hgm_burst_if.sv
../../rtl/if/hgm_beat_if.sv
../../rtl/if/hgm_free_if.sv
../../rtl/if/hgm_fault_if.sv
../../rtl/if/hgm_abort_if.sv
../../rtl/if/hgm_status_if.sv
../../rtl/prim/hgm_ram_flops.sv
../../rtl/prim/hgm_ram_1r1w.sv
../../rtl/prim/hgm_fifo.sv
../../rtl/ret/hgm_ret_ids.sv
../../rtl/hgm_return_buf.sv
../../rtl/chk/hgm_return_buf_chk.sv
hgm_return_buf_formal.sv
