rtl/rrec/ogc_rrec_walk.v
rtl/rrec/ogc_rrec_stage.v
rtl/rrec/ogc_rrec_gather.v
rtl/rrec/ogc_rrec.v
