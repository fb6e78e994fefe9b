# The source latency of io_clock follows the insertion delay of the unit's own clock tree at each
# corner, the mean clock arrival at its flops and macros in the routed layout (tree_wc_mean and
# tree_bc_mean of wdw_final.rpt, written by make pnr-<unit>). A unit without a figure for a
# corner keeps the 250 ps estimate there.
set io_latency [dict create WC 250 BC 250]
switch -- $::env(WDW_BLOCK) {
  dma {
    dict set io_latency WC 280.1
    dict set io_latency BC 158.6
  }
  lane {
    dict set io_latency WC 312.5
    dict set io_latency BC 179.9
  }
  ring_seg {
    dict set io_latency WC 148.0
    dict set io_latency BC 81.0
  }
  sched {
    dict set io_latency WC 335.9
    dict set io_latency BC 193.1
  }
  spill_ghash {
    dict set io_latency WC 160.2
    dict set io_latency BC 88.7
  }
  spill_aes_rounds {
    dict set io_latency WC 193.3
    dict set io_latency BC 108.1
  }
}
