# =============================================================================
# wtt_handshake.sby : handshake crossing proof and covers
# =============================================================================

# Width 8 and two free clocks. The proof is unbounded (abc pdr). The two
# waits counted in rounds are checked to a bounded depth only, because pdr
# does not close on their counters within the time limit.

[tasks]
prove
bounds
cover

[options]
prove: mode prove
bounds: mode bmc
bounds: depth 50
cover: mode cover
cover: depth 60
multiclock on

[engines]
prove: abc pdr
bounds: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top wtt_handshake -G Width=8 wtt_sync_bit.sv wtt_handshake.sv wtt_handshake_props.sv
bounds: read_slang -D FORMAL -D HANDSHAKE_BOUNDS --top wtt_handshake -G Width=8 wtt_sync_bit.sv wtt_handshake.sv wtt_handshake_props.sv
cover: read_slang -D FORMAL -D HANDSHAKE_BOUNDS --top wtt_handshake -G Width=8 wtt_sync_bit.sv wtt_handshake.sv wtt_handshake_props.sv
read_verilog -formal -sv wtt_handshake_formal.sv
prep -top wtt_handshake_formal

[files]
../rtl/lib/wtt_sync_bit.sv
../rtl/lib/wtt_handshake.sv
wtt_handshake_props.sv
wtt_handshake_formal.sv
