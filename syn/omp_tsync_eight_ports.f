syn/omp_tsync_eight_ports.sv
