# =============================================================================
# wtt_handshake.sby : handshake crossing proof and covers
# =============================================================================

# Width 8 and two free clocks. The proof is unbounded (abc pdr).

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 60
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top wtt_handshake -G Width=8 wtt_sync_bit.sv wtt_handshake.sv wtt_handshake_props.sv
read_verilog -formal -sv wtt_handshake_formal.sv
prep -top wtt_handshake_formal

[files]
../rtl/lib/wtt_sync_bit.sv
../rtl/lib/wtt_handshake.sv
wtt_handshake_props.sv
wtt_handshake_formal.sv
