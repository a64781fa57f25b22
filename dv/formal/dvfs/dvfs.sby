# ============================================================================
# dvfs.sby : DVFS ordering and progress proofs at two clusters
# ============================================================================

[tasks]
prove
drain_pdr
drain_bmc

[options]
prove: mode prove
prove: depth 16
drain_pdr: mode prove
drain_bmc: mode bmc
drain_bmc: depth 160
# The clock toggles on every step, so a cycle is two steps
multiclock on
timeout 1800

[engines]
prove: smtbmc yices
drain_pdr: abc pdr
drain_bmc: smtbmc yices

[script]
read_verilog -formal chb_formal_clock.v
prove: read_slang -D SYNTHESIS --top chb_dvfs_formal chb_pkg.sv chb_clock_gate.sv chb_dvfs_seq.sv harness.sv
drain_pdr: read_slang -D SYNTHESIS -D CHECK_DRAIN --top chb_dvfs_formal chb_pkg.sv chb_clock_gate.sv chb_dvfs_seq.sv harness.sv
drain_bmc: read_slang -D SYNTHESIS -D CHECK_DRAIN --top chb_dvfs_formal chb_pkg.sv chb_clock_gate.sv chb_dvfs_seq.sv harness.sv
prep -top chb_dvfs_formal

[files]
../../../rtl/chb_pkg.sv
../../../rtl/chb_clock_gate.sv
../../../rtl/chb_dvfs_seq.sv
chb_formal_clock.v
harness.sv
