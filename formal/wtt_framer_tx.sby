# =============================================================================
# wtt_framer_tx.sby : transmit framer proof and covers
# =============================================================================

# Full widths. The user stream, requests, reset and time value are free in
# every cycle. The proof is unbounded (k-induction).

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top wtt_framer_tx_formal wtt_pkg.sv wtt_crc16.sv wtt_framer_tx.sv wtt_framer_tx_props.sv wtt_framer_tx_formal.sv
prep -top wtt_framer_tx_formal

[files]
../rtl/wtt_pkg.sv
../rtl/wtt_crc16.sv
../rtl/wtt_framer_tx.sv
wtt_framer_tx_props.sv
wtt_framer_tx_formal.sv
