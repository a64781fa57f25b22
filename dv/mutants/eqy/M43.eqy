# Equivalence of mutant M43 with the product RTL (chb_activity_acc)

[gold]
read_slang -D SYNTHESIS --top chb_activity_acc GOLD/chb_pkg.sv GOLD/chb_full_adder.sv GOLD/chb_ripple_adder.sv GOLD/chb_ram_1r1w.sv GOLD/chb_activity_acc.sv
prep -top chb_activity_acc

[gate]
read_slang -D SYNTHESIS --top chb_activity_acc GATE/chb_pkg.sv GATE/chb_full_adder.sv GATE/chb_ripple_adder.sv GATE/chb_ram_1r1w.sv GATE/chb_activity_acc.sv
prep -top chb_activity_acc

[strategy sat]
use sat
depth 2
