rtl/common/ogc_fifo.v
rtl/common/ogc_arb_fixed.v
rtl/common/ogc_arb_rr.v
rtl/common/ogc_ram_sp.v
rtl/common/ogc_ram_1r1w.v
