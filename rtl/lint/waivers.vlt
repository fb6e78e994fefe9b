`verilator_config

// package constants and types are shared by every unit, so one build may leave some unused
lint_off -rule UNUSEDPARAM -file "*/wdw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/wdw_primes_pkg.sv"

// the struct member queue only shares its name with a C++ library type; the generated model
// prefixes every member, so nothing clashes
lint_off -rule SYMRSVDWORD -file "*/wdw_pkg.sv" -match "*'queue'*"
