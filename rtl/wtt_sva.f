rtl/sva/wtt_apb_slave_checker.sv
rtl/sva/wtt_ddmtd_channel_checker.sv
rtl/sva/wtt_ddmtd_port_checker.sv
rtl/sva/wtt_ddmtd_result_checker.sv
rtl/sva/wtt_div_serial_checker.sv
rtl/sva/wtt_exchange_checker.sv
rtl/sva/wtt_framer_rx_checker.sv
rtl/sva/wtt_framer_tx_checker.sv
rtl/sva/wtt_handshake_checker.sv
rtl/sva/wtt_merger_arith_checker.sv
rtl/sva/wtt_merger_checker.sv
rtl/sva/wtt_mul_serial_checker.sv
rtl/sva/wtt_pps_event_checker.sv
rtl/sva/wtt_regs_fifo_checker.sv
rtl/sva/wtt_servo_checker.sv
rtl/sva/wtt_timebase_checker.sv
rtl/sva/wtt_xchg_arith_checker.sv
rtl/sva/wtt_xchg_count_checker.sv
rtl/sva/wtt_xchg_master_checker.sv
rtl/sva/wtt_xchg_slave_checker.sv
