rtl/enc/ogc_enc_front.v
rtl/enc/ogc_enc_pack.v
rtl/enc/ogc_enc_core.v
rtl/enc/ogc_enc.v
