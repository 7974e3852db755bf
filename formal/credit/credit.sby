# Credit unit send counters, k-induction and a cover
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 6
timeout 300

[engines]
smtbmc yices

[script]
read_slang -I . abd_defines.vh abd_credit.v abd_credit_fv.sv --top abd_credit_fv
prep -top abd_credit_fv

[files]
../../rtl/abd_defines.vh
../../rtl/flit/abd_credit.v
abd_credit_fv.sv
