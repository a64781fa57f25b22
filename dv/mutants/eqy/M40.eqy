# Equivalence of mutant M40 with the product RTL (chb_limit_law)

[gold]
read_slang -D SYNTHESIS --top chb_limit_law GOLD/chb_pkg.sv GOLD/chb_clock_gate.sv GOLD/chb_limit_law.sv
prep -top chb_limit_law

[gate]
read_slang -D SYNTHESIS --top chb_limit_law GATE/chb_pkg.sv GATE/chb_clock_gate.sv GATE/chb_limit_law.sv
prep -top chb_limit_law

[strategy sat]
use sat
depth 2
