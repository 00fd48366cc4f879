rtl/dec/ogc_prune_layer.v
rtl/dec/ogc_prune_filter.v
rtl/dec/ogc_prune_assign.v
rtl/dec/ogc_prune.v
