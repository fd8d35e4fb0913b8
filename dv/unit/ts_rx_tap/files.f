dv/unit/ts_rx_tap/tb_ts_rx_tap.sv
