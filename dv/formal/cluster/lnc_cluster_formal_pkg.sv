// Configuration of the cluster proofs
package lnc_cluster_formal_pkg;

  // The proofs take 32 KiB of memory, so that the home zeroes its state
  // region in four writes instead of eight and the cores open earlier. The
  // harness keeps the 64 KiB of FormalCfg in the simulator.
  function automatic lnc_pkg::cfg_t proof_cfg();
    proof_cfg = lnc_pkg::FormalCfg;
`ifdef LNC_FORMAL_SMALL_MEMORY
    proof_cfg.mem_bytes_log2 = 15;
`endif
  endfunction

  localparam lnc_pkg::cfg_t ProofCfg = proof_cfg();

endpackage
