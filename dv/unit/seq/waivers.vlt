`verilator_config

// the shared package names a struct member queue, which is only a C++ library word
lint_off -rule SYMRSVDWORD -file "*/wdw_pkg.sv"

// the datapath package serves the lanes, the engine model here uses none of it
lint_off -rule UNUSEDPARAM -file "*/wdw_dp_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/wdw_dp_pkg.sv"
