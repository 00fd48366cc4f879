-f rtl/dec/prune.f
rtl/dec/ogc_dec_ptr.v
rtl/dec/ogc_llr_fg.v
rtl/dec/ogc_llr.v
rtl/dec/ogc_dec_node.v
rtl/dec/ogc_dec_split.v
rtl/dec/ogc_psum_level.v
rtl/dec/ogc_dl_walk.v
rtl/dec/ogc_dl_syn.v
rtl/dec/ogc_psum_trace.v
rtl/dec/ogc_psum_store.v
rtl/dec/ogc_psum.v
rtl/dec/ogc_dec_sched.v
rtl/dec/ogc_dec.v
