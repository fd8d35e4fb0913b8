+incdir+dv/tsync
dv/tsync/omp_ts_tb_pkg.sv
dv/tsync/omp_ts_ref_pkg.sv
dv/tsync/omp_ts_sync_ref_pkg.sv
dv/tsync/tb_tsync.sv
