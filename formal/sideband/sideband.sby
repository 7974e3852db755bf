# Sideband register responder against a far requester model, k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 20
timeout 300

[engines]
smtbmc yices

[script]
read_slang -I . -I link abd_defines.vh abd_sideband_crc8.v abd_sideband_frames.v abd_sideband.v abd_sideband_fv.sv --top abd_sideband_fv
prep -top abd_sideband_fv

[files]
../../rtl/abd_defines.vh
link/abd_sb_msg.vh ../../rtl/link/abd_sb_msg.vh
../../rtl/link/abd_sideband_crc8.v
../../rtl/link/abd_sideband.v
abd_sideband_frames.v
abd_sideband_fv.sv
