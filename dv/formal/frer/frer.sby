# Recovery never delivers a sequence number twice inside its history window
# (omp_frer_deliver_check), for two functions with a history of 4, a
# millisecond of six cycles and the counter RAM left free. prove is
# k-induction at depth 12 and holds without a bound, with the invariants of
# omp_frer_formal written as assertions. cover reaches a second copy of a
# delivered number asking for its decision after a wrap or a timeout, first
# at step 10.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 12
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL omp_pkg.sv omp_fifo.sv omp_cnt_ram_free.sv omp_frer_vector.sv omp_frer_count.sv omp_frer_rcv.sv omp_frer_deliver_check.sv omp_frer_deliver_bind.sv omp_frer_formal.sv --top omp_frer_formal
prep -top omp_frer_formal

[files]
rtl/common/omp_pkg.sv
rtl/common/omp_fifo.sv
dv/formal/frer/omp_cnt_ram_free.sv
rtl/rx/omp_frer_vector.sv
rtl/rx/omp_frer_count.sv
rtl/rx/omp_frer_rcv.sv
dv/formal/frer/omp_frer_deliver_check.sv
dv/formal/frer/omp_frer_deliver_bind.sv
dv/formal/frer/omp_frer_formal.sv
