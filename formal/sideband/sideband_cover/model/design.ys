# running in sideband_cover/src/
read_slang -I . -I link abd_defines.vh abd_sideband_crc8.v abd_sideband_frames.v abd_sideband.v abd_sideband_fv.sv --top abd_sideband_fv
prep -top abd_sideband_fv

hierarchy -smtcheck
rename -witness
write_jny -no-connections ../model/design.json
write_rtlil ../model/design.il
