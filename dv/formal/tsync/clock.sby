# The clock unit (omp_ts_clock) with free increment loads, rate loads, sets
# and steps. The local clock advances by its increment in force at every
# edge, with the carries from fraction to nanoseconds and from nanoseconds to
# seconds. The synchronized clock does the same with its own increment except
# at the edge a step lands, which is the fourth after its request. There a
# set gives exactly its value, and a step adds to or takes from the time that
# edge would otherwise have had, with the same carries and borrows. The step
# count counts that edge, ptp_time_o shows the synchronized time of the edge
# before, and the nanoseconds stay below 10^9 (omp_ts_clock_check). prove is
# k-induction at depth 5 and holds without a bound. cover reaches a rate in
# force, a backward step landing across a second and a nanosecond wrap after
# a set.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 8
timeout 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL omp_pkg.sv omp_ts_pkg.sv omp_ts_clock_acc.sv omp_ts_clock.sv omp_ts_clock_check.sv omp_ts_clock_check_bind.sv omp_ts_clock_formal.sv --top omp_ts_clock_formal
prep -flatten -top omp_ts_clock_formal

[files]
rtl/common/omp_pkg.sv
rtl/tsync/omp_ts_pkg.sv
rtl/tsync/omp_ts_clock_acc.sv
rtl/tsync/omp_ts_clock.sv
dv/formal/tsync/omp_ts_clock_check.sv
dv/formal/tsync/omp_ts_clock_check_bind.sv
dv/formal/tsync/omp_ts_clock_formal.sv
