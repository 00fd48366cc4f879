rtl/seq/ogc_seq.v
rtl/seq/ogc_rrec_join.v
