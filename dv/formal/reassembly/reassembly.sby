# Every frame that omp_mm_rx delivers good at its preemptable output is one
# source frame whole, delivered once and in order. The source sends fragments
# of 4 data bytes over a link that may lose, corrupt or cut an mPacket, and the
# receiver takes such mPackets through min_frame_bytes. cover reaches the
# second multi-fragment frame delivered whole with an express frame between
# its fragments at step 32 on a clean link, and bmc runs through that step.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 33
cover: mode cover
cover: depth 36
timeout 900

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -D SYNTHESIS -G FragBytes=4 omp_pkg.sv omp_crc32.sv omp_xgmii_dec.sv omp_mm_rx.sv omp_mm_rx_formal.sv --top omp_mm_rx_formal
cover: read_slang -D SYNTHESIS -G FragBytes=4 -G CleanLink=1 omp_pkg.sv omp_crc32.sv omp_xgmii_dec.sv omp_mm_rx.sv omp_mm_rx_formal.sv --top omp_mm_rx_formal
prep -top omp_mm_rx_formal

[files]
rtl/common/omp_pkg.sv
dv/formal/reassembly/omp_crc32.sv
rtl/rx/omp_xgmii_dec.sv
rtl/rx/omp_mm_rx.sv
dv/formal/reassembly/omp_mm_rx_formal.sv
