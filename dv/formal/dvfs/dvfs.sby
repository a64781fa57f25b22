# ============================================================================
# dvfs.sby : DVFS ordering and progress proofs at two clusters
# ============================================================================

[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
# With multiclock every clock cycle takes two steps, so 20 steps are 10 cycles
bmc: depth 20
multiclock on

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -D SYNTHESIS --top chb_dvfs_formal chb_pkg.sv chb_clock_gate.sv chb_dvfs_seq.sv harness.sv
prep -top chb_dvfs_formal

[files]
../../../rtl/chb_pkg.sv
../../../rtl/chb_clock_gate.sv
../../../rtl/chb_dvfs_seq.sv
harness.sv
