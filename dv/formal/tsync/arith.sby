# The job queue of the arithmetic unit (omp_ts_arith_queue) at six places,
# with requesters that hold each job and its kind until the answer and a
# free sequencer that answers granted jobs one at a time and asks for the
# next job at any time. At most one job is granted a cycle, only a job that
# waits and only once, an urgent job before every plain one, jobs of a class
# in arrival order with ties to the lower place, a grant in every cycle that
# asks for one while a job waits, and each place is held from its arrival to
# its answer (omp_ts_arith_check). prove is k-induction and holds without a
# bound, with the invariants of omp_ts_arith_formal. cover reaches an urgent
# job granted ahead of an older plain one, a tie and all six places waiting.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -G NumReq=6 omp_ts_arith_queue.sv omp_ts_arith_check.sv omp_ts_arith_check_bind.sv omp_ts_arith_formal.sv --top omp_ts_arith_formal
prep -flatten -top omp_ts_arith_formal

[files]
rtl/tsync/omp_ts_arith_queue.sv
dv/formal/tsync/omp_ts_arith_check.sv
dv/formal/tsync/omp_ts_arith_check_bind.sv
dv/formal/tsync/omp_ts_arith_formal.sv
