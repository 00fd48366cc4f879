+incdir+rtl
-f rtl/common/common.f
-f rtl/top/top.f
-f rtl/jobq/jobq.f
-f rtl/dma/dma.f
-f rtl/seq/seq.f
-f rtl/comb/comb.f
-f rtl/rrec/rrec.f
-f rtl/froz/froz.f
-f rtl/dec/dec.f
-f rtl/enc/enc.f
-f rtl/rmd/rmd.f
