rtl/rmd/ogc_rmd_route.v
rtl/rmd/ogc_rmd_ring.v
rtl/rmd/ogc_rmd_fht.v
rtl/rmd/ogc_rmd_search.v
rtl/rmd/ogc_rmd_ctrl.v
rtl/rmd/ogc_rmd.v
