rtl/comb/ogc_comb_table.v
rtl/comb/ogc_comb_engine.v
rtl/comb/ogc_comb.v
