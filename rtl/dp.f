rtl/dp/hgm_dp_pkg.sv
rtl/dp/hgm_lzc.sv
rtl/dp/hgm_fma32.sv
rtl/dp/hgm_dequant_prep.sv
rtl/dp/hgm_dequant.sv
rtl/dp/hgm_dp_skid.sv
rtl/dp/hgm_realign.sv
rtl/hgm_align_conv.sv
rtl/dp/hgm_reduce_group.sv
rtl/hgm_reduce.sv
