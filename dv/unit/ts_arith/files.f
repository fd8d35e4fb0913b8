dv/unit/ts_arith/tb_ts_arith.sv
