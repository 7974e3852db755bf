# Credit unit send counters, k-induction
[options]
mode prove
depth 2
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
