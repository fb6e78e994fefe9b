../wdw_fwd_unit.sv
../wdw_fwd_conv.sv
../wdw_fwd_feed.sv
../wdw_fwd_boot.sv
../wdw_fwd.sv
