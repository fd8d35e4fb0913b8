# A frame builder (omp_ts_msg_tx) with free requests from its three sources,
# free ready and free resets. Frames are never interleaved, and a cycle
# without a word follows each. A frame starts only in the cycle after a
# request is taken for it, carries the message taken and ends with last,
# valid and the word hold while ready is low, and the words add up to the
# len field. A request is taken only when valid, one at a time and between
# frames, and a request held while ready stays high is taken within 24
# cycles unless a source ahead of it is taken (omp_ts_msg_check). prove is
# k-induction at depth 10 and holds without a bound, with the invariants of
# omp_ts_msg_formal. cover reaches the longest wait, a Follow_Up ended after
# a stall and a first word after a cut frame.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 30
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL omp_pkg.sv omp_ts_pkg.sv omp_ts_msg_tx.sv omp_ts_msg_check.sv omp_ts_msg_check_bind.sv omp_ts_msg_formal.sv --top omp_ts_msg_formal
prep -flatten -top omp_ts_msg_formal

[files]
rtl/common/omp_pkg.sv
rtl/tsync/omp_ts_pkg.sv
rtl/tsync/omp_ts_msg_tx.sv
dv/formal/tsync/omp_ts_msg_check.sv
dv/formal/tsync/omp_ts_msg_check_bind.sv
dv/formal/tsync/omp_ts_msg_formal.sv
