# Equivalence of mutant M19 with the product RTL (chb_log_conv)

[gold]
read_slang -D SYNTHESIS --top chb_log_conv GOLD/chb_pkg.sv GOLD/chb_log_table.sv GOLD/chb_log_conv.sv
prep -top chb_log_conv

[gate]
read_slang -D SYNTHESIS --top chb_log_conv GATE/chb_pkg.sv GATE/chb_log_table.sv GATE/chb_log_conv.sv
prep -top chb_log_conv

[strategy sat]
use sat
depth 2
