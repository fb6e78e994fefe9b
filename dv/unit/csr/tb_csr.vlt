`verilator_config

// The testbench presets counters just below 2^32, because counting there from reset would take
// hours. Only this unit build sees these attributes.
public_flat_rw -module "wdw_csr_stats" -var "engine_r"
public_flat_rw -module "wdw_ram_1r1w" -var "mem"
