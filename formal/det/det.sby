# Deterministic release buffer, 4-entry RAM. bmc: release times anywhere within 2,048 ns of
# arrival, 12 cycles. wait: release times at most 8 cycles after arrival, 12 cycles, so that a
# message is followed through its whole wait to its release.
[tasks]
bmc
wait
cover

[options]
bmc: mode bmc
bmc: depth 12
wait: mode bmc
wait: depth 12
cover: mode cover
cover: depth 12
timeout 420

[engines]
smtbmc yices

[script]
bmc: read_slang -I . abd_defines.vh abd_ram_sp.v abd_det_release.v abd_det_release_fv.sv --top abd_det_release_fv
wait: read_slang -G WAIT=8 -I . abd_defines.vh abd_ram_sp.v abd_det_release.v abd_det_release_fv.sv --top abd_det_release_fv
cover: read_slang -G WAIT=8 -I . abd_defines.vh abd_ram_sp.v abd_det_release.v abd_det_release_fv.sv --top abd_det_release_fv
prep -top abd_det_release_fv
# Registers without reset start at zero, so that Yosys can remove the message bits that stay zero
flatten
memory_map
opt
setundef -zero -init w:u_release.*
opt
opt_clean

[files]
../../rtl/abd_defines.vh
../../rtl/common/abd_ram_sp.v
../../rtl/stream/abd_det_release.v
abd_det_release_fv.sv
