# Replay unit and rxcheck through a lossy channel, 4-flit buffer, BMC of 16 cycles
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I . abd_defines.vh abd_ram_sp.v abd_crc32.v abd_replay.v abd_rxcheck.v abd_replay_fv.sv --top abd_replay_fv
prep -top abd_replay_fv
# Registers without reset start at zero, so that Yosys can remove the flit bits that stay zero
flatten
memory_map
opt -full
setundef -zero -init w:u_replay.* w:u_rxcheck.* w:chan_data_reg
splitcells
opt -full
opt_clean

[files]
../../rtl/abd_defines.vh
../../rtl/common/abd_ram_sp.v
../../rtl/flit/abd_crc32.v
../../rtl/flit/abd_replay.v
../../rtl/flit/abd_rxcheck.v
abd_replay_fv.sv
