../wdw_lane.sv
../wdw_mme.sv
