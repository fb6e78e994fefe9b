`verilator_config

// package constants and types are shared by every unit, so one build may leave some unused
lint_off -rule UNUSEDPARAM -file "*/wdw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/wdw_primes_pkg.sv"
