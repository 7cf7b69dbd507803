# =============================================================================
# wtt_xchg_slave.sby : slave exchange table proof and covers
# =============================================================================

# Four slots and full widths. The proof is unbounded (k-induction).

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top wtt_xchg_slave_formal wtt_pkg.sv wtt_xchg_slave.sv wtt_xchg_slave_props.sv wtt_xchg_slave_formal.sv
prep -top wtt_xchg_slave_formal

[files]
../rtl/wtt_pkg.sv
../rtl/wtt_xchg_slave.sv
wtt_xchg_slave_props.sv
wtt_xchg_slave_formal.sv
