# Equivalence of mutant M05: the mutated line against the original
[gold]
read_verilog m05_gold.v
prep -top m05_line

[gate]
read_verilog m05_gate.v
prep -top m05_line

[strategy sat]
use sat
depth 1
