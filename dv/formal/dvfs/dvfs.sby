# ============================================================================
# dvfs.sby : DVFS ordering and progress proofs at two clusters
# ============================================================================

[tasks]
prove
induction
bmc

[options]
prove: mode prove
induction: mode prove
induction: depth 40
bmc: mode bmc
# With multiclock every clock cycle takes two steps
bmc: depth 30
multiclock on

[engines]
prove: abc pdr
induction: smtbmc yices
bmc: smtbmc yices

[script]
read_slang -D SYNTHESIS --top chb_dvfs_formal chb_pkg.sv chb_clock_gate.sv chb_dvfs_seq.sv harness.sv
prep -top chb_dvfs_formal

[files]
../../../rtl/chb_pkg.sv
../../../rtl/chb_clock_gate.sv
../../../rtl/chb_dvfs_seq.sv
harness.sv
