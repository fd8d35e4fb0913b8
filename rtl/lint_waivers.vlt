`verilator_config
// Package constants are shared by every unit, and each unit uses some of them
lint_off -rule UNUSEDPARAM -file "*/omp_pkg.sv"
// Assertions stop checking while reset is asserted, so the asynchronous reset
// also feeds the disable condition of every concurrent assertion
lint_off -rule SYNCASYNCNET
// The receive tap's abort field shares a name with a C library function
lint_off -rule SYMRSVDWORD -file "*/omp_pkg.sv" -match "*abort*"
// Likewise the time synchronization core's package
lint_off -rule UNUSEDPARAM -file "*/omp_ts_pkg.sv"
// The Sync result's out-of-range flag shares a name with a C++ keyword of old
lint_off -rule SYMRSVDWORD -file "*/omp_ts_pkg.sv" -match "*far*"
