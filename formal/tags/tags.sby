# Slave-side tag table, 4 tags and 2-bit IDs, k-induction and a cover
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang abd_axi_slave_tags.v abd_axi_slave_tags_fv.sv --top abd_axi_slave_tags_fv
prep -top abd_axi_slave_tags_fv

[files]
../../rtl/axi/abd_axi_slave_tags.v
abd_axi_slave_tags_fv.sv
