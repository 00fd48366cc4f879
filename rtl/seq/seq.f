rtl/seq/ogc_seq_front.v
rtl/seq/ogc_seq_back.v
rtl/seq/ogc_seq_short.v
rtl/seq/ogc_seq.v
rtl/seq/ogc_rrec_join.v
