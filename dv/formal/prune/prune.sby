[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top ogc_prune_formal -G MAX_L=4 ogc_prune_layer.v ogc_prune_filter.v ogc_prune_assign.v ogc_prune_formal.sv
prep -top ogc_prune_formal

[files]
rtl/ogc_defines.vh
rtl/dec/ogc_prune_layer.v
rtl/dec/ogc_prune_filter.v
rtl/dec/ogc_prune_assign.v
dv/formal/prune/ogc_prune_formal.sv
