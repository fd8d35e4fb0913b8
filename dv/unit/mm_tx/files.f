dv/formal/omp_tx_props.sv
dv/formal/omp_tx_props_mm_tx_bind.sv
dv/unit/mm_tx/tb_mm_tx.sv
