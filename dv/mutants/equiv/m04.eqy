# Equivalence of mutant M04: the mutated line against the original
[gold]
read_verilog m04_gold.v
prep -top m04_line

[gate]
read_verilog m04_gate.v
prep -top m04_line

[strategy sat]
use sat
depth 1
