[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top ogc_prune_node_formal -G MAX_L=4 ogc_prune_layer.v ogc_prune_filter.v ogc_prune_assign.v ogc_prune.v ogc_prune_node_formal.sv
prep -top ogc_prune_node_formal

[files]
rtl/ogc_defines.vh
rtl/dec/ogc_prune_layer.v
rtl/dec/ogc_prune_filter.v
rtl/dec/ogc_prune_assign.v
rtl/dec/ogc_prune.v
dv/formal/prune/ogc_prune_node_formal.sv
