[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
multiclock on

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
read_verilog -formal chb_formal_clock.v
read_slang -D SYNTHESIS --top chb_fastpath_formal chb_pkg.sv chb_clock_gate.sv chb_margin_agg.sv chb_droop_seq.sv harness.sv
prep -top chb_fastpath_formal

[files]
../../../rtl/chb_pkg.sv
../../../rtl/chb_clock_gate.sv
../../../rtl/chb_margin_agg.sv
../../../rtl/chb_droop_seq.sv
../chb_formal_clock.v
harness.sv
