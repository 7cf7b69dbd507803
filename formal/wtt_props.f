formal/wtt_handshake_props.sv
formal/wtt_regs_fifo_props.sv
formal/wtt_xchg_slave_props.sv
formal/wtt_timebase_props.sv
formal/wtt_xchg_master_props.sv
formal/wtt_framer_tx_props.sv
