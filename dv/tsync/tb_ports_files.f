+incdir+dv/tsync
dv/tsync/omp_ts_tb_pkg.sv
dv/tb/omp_tb_pkg.sv
dv/tsync/tb_tsync_ports.sv
