rtl/top/ogc_regs.v
rtl/top/ogc_top.v
