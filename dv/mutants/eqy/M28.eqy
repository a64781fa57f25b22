# Equivalence of mutant M28 with the product RTL (chb_dvfs_seq)

[gold]
read_slang -D SYNTHESIS --top chb_dvfs_seq GOLD/chb_pkg.sv GOLD/chb_clock_gate.sv GOLD/chb_dvfs_core_rails.sv GOLD/chb_dvfs_seq.sv
prep -top chb_dvfs_seq

[gate]
read_slang -D SYNTHESIS --top chb_dvfs_seq GATE/chb_pkg.sv GATE/chb_clock_gate.sv GATE/chb_dvfs_core_rails.sv GATE/chb_dvfs_seq.sv
prep -top chb_dvfs_seq

[strategy sat]
use sat
depth 2
