# The source latency of io_clock follows the insertion delay of the block's own clock tree at
# each corner, the mean clock arrival at its flops and macros in its routed layout (tree_wc_mean
# and tree_bc_mean of wdw_final.rpt, written by make pnr-<block>). keys, rev, spill_aes_back,
# spill_block and csr_reduced have no finished layout and carry the mean arrival after clock tree
# synthesis instead. A block without a figure keeps the 250 ps estimate.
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
  spill_aes_back {
    dict set io_latency WC 249.0
    dict set io_latency BC 156.4
  }
  spill_block {
    dict set io_latency WC 270.8
    dict set io_latency BC 173.2
  }
  spill_ctrl {
    dict set io_latency WC 121.7
    dict set io_latency BC 62.2
  }
  spill_gcm_mode {
    dict set io_latency WC 151.4
    dict set io_latency BC 69.8
  }
  spill_key {
    dict set io_latency WC 129.6
    dict set io_latency BC 61.3
  }
  spill_keyexp {
    dict set io_latency WC 130.4
    dict set io_latency BC 62.7
  }
  spill_table {
    dict set io_latency WC 170.9
    dict set io_latency BC 88.5
  }
  keys {
    dict set io_latency WC 557.2
    dict set io_latency BC 370.4
  }
  rev {
    dict set io_latency WC 438.4
    dict set io_latency BC 280.1
  }
  csr_reduced {
    dict set io_latency WC 317.4
    dict set io_latency BC 194.3
  }
  spill_aes_rounds {
    dict set io_latency WC 193.3
    dict set io_latency BC 108.1
  }
}
