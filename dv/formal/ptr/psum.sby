[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang --top ogc_ptr_formal -G MAX_L=4 -G LEVELS=4 ogc_dec_ptr.v ogc_ptr_shadow.sv ogc_ptr_formal.sv
prep -top ogc_ptr_formal

[files]
rtl/dec/ogc_dec_ptr.v
dv/formal/ptr/ogc_ptr_shadow.sv
dv/formal/ptr/ogc_ptr_formal.sv
