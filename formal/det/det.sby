# Deterministic release buffer, 4-entry RAM, BMC of 12 cycles
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 14
timeout 420

[engines]
smtbmc yices

[script]
read_slang -I . abd_defines.vh abd_ram_sp.v abd_det_release.v abd_det_release_fv.sv --top abd_det_release_fv
prep -top abd_det_release_fv

[files]
../../rtl/abd_defines.vh
../../rtl/common/abd_ram_sp.v
../../rtl/stream/abd_det_release.v
abd_det_release_fv.sv
