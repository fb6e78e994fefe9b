`verilator_config

// one compiled copy of the datapath serves all 64 lanes, which keeps the build short
no_inline -module "wdw_lane_core"
no_inline -module "wdw_mme_mm"
no_inline -module "wdw_mme_prog"
no_inline -module "wdw_mme_short"
