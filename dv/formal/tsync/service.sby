# The arithmetic unit (omp_ts_arith with its queue and sequencer) at one
# place, with a free requester that holds each job, its kind and its
# operands until the answer and may raise the next in the cycle after. Every
# answer comes exactly the job's service time after its load, and never
# without a job in service (omp_ts_service_check). Two or more places made
# the bmc several times slower, and the job queue setup covers what they add.
# bmc is bounded at depth 45. cover reaches the answer of a second job at
# step 11 and an answer of every job type, the last the Sync receipt job's
# at step 40, so the bmc runs past each of them.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 45
cover: mode cover
cover: depth 45
timeout 600

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL omp_pkg.sv omp_ts_pkg.sv omp_ts_tdiff.sv omp_ts_mul.sv omp_ts_div.sv omp_ts_stamp_sum.sv omp_ts_arith_queue.sv omp_ts_arith.sv omp_ts_service_check.sv omp_ts_service_check_bind.sv omp_ts_service_formal.sv --top omp_ts_service_formal
prep -flatten -top omp_ts_service_formal
# The sequencer's program becomes logic rather than a ROM
memory_map
opt -fast

[files]
rtl/common/omp_pkg.sv
rtl/tsync/omp_ts_pkg.sv
rtl/tsync/omp_ts_tdiff.sv
rtl/tsync/omp_ts_mul.sv
rtl/tsync/omp_ts_div.sv
rtl/tsync/omp_ts_stamp_sum.sv
rtl/tsync/omp_ts_arith_queue.sv
rtl/tsync/omp_ts_arith.sv
dv/formal/tsync/omp_ts_service_check.sv
dv/formal/tsync/omp_ts_service_check_bind.sv
dv/formal/tsync/omp_ts_service_formal.sv
