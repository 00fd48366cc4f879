[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang --top ogc_ptr_walk_formal -G MAX_L=4 -G LEVELS=9 ogc_dec_ptr.v ogc_ptr_shadow.sv ogc_ptr_walk_formal.sv
prep -top ogc_ptr_walk_formal

[files]
rtl/dec/ogc_dec_ptr.v
dv/formal/ptr/ogc_ptr_shadow.sv
dv/formal/ptr/ogc_ptr_walk_formal.sv
