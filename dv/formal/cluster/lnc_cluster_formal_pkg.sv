// Configuration of the cluster proofs
package lnc_cluster_formal_pkg;

  // FormalCfg with every buffer and table at the smallest size the RTL takes.
  // FormalCfg itself stays as it is, because the unit benches and the
  // proof-size top-level tests are sized and checked against it.
  //
  // The proofs also take 32 KiB of memory, so that the home zeroes its state
  // region in four writes instead of eight and the cores open earlier. The
  // harness keeps the 64 KiB of FormalCfg in the simulator.
  function automatic lnc_pkg::cfg_t proof_cfg();
    proof_cfg = lnc_pkg::FormalCfg;
    proof_cfg.wb_entries = 1;
    proof_cfg.filter_counters = 8;
    proof_cfg.home_trackers = 2;
    proof_cfg.mem_outstanding = 2;
    proof_cfg.reply_entries = 1;
    proof_cfg.request_timer_width = 10;
    proof_cfg.home_reply_buffers = 2;
    proof_cfg.home_block_entries = 2;
    proof_cfg.home_state_fills = 2;
`ifdef LNC_FORMAL_SMALL_MEMORY
    proof_cfg.mem_bytes_log2 = 15;
`endif
  endfunction

  localparam lnc_pkg::cfg_t ProofCfg = proof_cfg();

endpackage
