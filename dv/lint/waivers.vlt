`verilator_config
// Module names match file names; macro models share one file
lint_off -rule DECLFILENAME -file "*/dv/models/*"
