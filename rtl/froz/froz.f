rtl/froz/ogc_froz_rel_rom.v
rtl/froz/ogc_froz_elig.v
rtl/froz/ogc_froz_scan.v
rtl/froz/ogc_froz.v
