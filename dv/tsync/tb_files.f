+incdir+dv/tsync
dv/tsync/omp_ts_tb_pkg.sv
dv/tsync/omp_ts_ref_pkg.sv
dv/tsync/omp_ts_sync_ref_pkg.sv
dv/tsync/tb_tsync.sv
dv/formal/tsync/omp_ts_clock_check.sv
dv/formal/tsync/omp_ts_clock_check_bind.sv
dv/formal/tsync/omp_ts_msg_check.sv
dv/formal/tsync/omp_ts_msg_check_bind.sv
dv/formal/tsync/omp_ts_reset_check.sv
dv/formal/tsync/omp_ts_reset_check_bind.sv
dv/formal/tsync/omp_ts_arith_check.sv
dv/formal/tsync/omp_ts_arith_check_bind.sv
dv/formal/tsync/omp_ts_service_check.sv
dv/formal/tsync/omp_ts_service_check_bind.sv
