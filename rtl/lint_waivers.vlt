`verilator_config
// One module per file is the rule, but the include file holds no module
lint_off -rule DECLFILENAME -file "*abd_defines.vh"
