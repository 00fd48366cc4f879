[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top ogc_psum_store_formal -G MAX_L=4 ogc_ram_sp.v ogc_macro_models.v ogc_dec_ptr.v ogc_psum_store.v ogc_psum_store_formal.sv
prep -top ogc_psum_store_formal

[files]
rtl/ogc_defines.vh
common/ogc_ram_tiling.vh rtl/common/ogc_ram_tiling.vh
rtl/common/ogc_ram_sp.v
dv/models/ogc_macro_models.v
rtl/dec/ogc_dec_ptr.v
rtl/dec/ogc_psum_store.v
dv/formal/ptr/ogc_psum_store_formal.sv
