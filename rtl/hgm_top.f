-f rtl/hgm.f
-f rtl/front.f
-f rtl/csr.f
-f rtl/arb.f
-f rtl/ret.f
-f rtl/dp.f
-f rtl/out.f
rtl/hgm_top.sv
