+incdir+dv/tb
+define+OMP_CLS_PROBE
+define+OMP_GATE_PROBE
dv/tb/omp_ref_pkg.sv
dv/tb/omp_tb_pkg.sv
dv/tb/omp_rx_ref_pkg.sv
dv/tb/omp_cls_ref_pkg.sv
dv/tb/bfm_rx.sv
dv/formal/omp_tx_props.sv
dv/formal/omp_tx_props_bind.sv
dv/formal/frer/omp_frer_deliver_check.sv
dv/formal/frer/omp_frer_deliver_bind.sv
dv/tb/tb_top.sv
dv/tb/omp_cover.sv
dv/tb/omp_cover_cam.sv
