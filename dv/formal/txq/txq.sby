[tasks]
prove_guard prove guard
prove_no_guard prove
prove_drain drain guard
cover guard

[options]
prove: mode prove
drain: mode prove
drain: depth 4
cover: mode cover
cover: depth 24
# The read classes doubled the prove tasks' run time. prove_guard took 659 s beside the
# coverage runs and the mutants of a clean CI run, so the limit leaves room for a busier machine.
timeout 1800
multiclock on

[engines]
prove: abc pdr
drain: smtbmc yices
cover: smtbmc yices

[script]
prove_guard: read_slang -D FORMAL -G GUARD_EN=1 --top lbn_txq_formal -F txq.f
prove_no_guard: read_slang -D FORMAL -G GUARD_EN=0 --top lbn_txq_formal -F txq.f
drain: read_slang -D FORMAL -G GUARD_EN=1 -G STABLE_CONFIG=1 --top lbn_txq_formal -F txq.f
cover: read_slang -D FORMAL -G GUARD_EN=1 -G STABLE_CONFIG=1 --top lbn_txq_formal -F txq.f
prep -top lbn_txq_formal
drain: chformal -assert -remove */c:* */c:g_stable_config.* %d

[files]
txq.f
../../../rtl/lbn_pkg.sv
../../../rtl/lbn_clock_gate.sv
../../../rtl/lbn_ram_1r1w.sv
../../../rtl/lbn_txq_scan.sv
../../../rtl/lbn_txq_entries.sv
../../../rtl/lbn_txq_core.sv
lbn_txq_formal.sv
