// Register block testbench with five nodes, no I/O stop and reset values at their field limits
module lnc_regs_tb_odd;

  localparam lnc_pkg::cfg_t OddCfg = '{
      num_nodes: 5,
      num_homes: 2,
      io_present: 1'b0,
      num_frames: 5,
      mem_bytes_log2: 32,
      l2_sets: 32,
      l2_ways: 8,
      num_mshrs: 8,
      wb_entries: 4,
      filter_counters: 2048,
      home_trackers: 16,
      state_cache_entries: 64,
      mem_outstanding: 16,
      bridge_inflight: 16,
      retry_limit_reset: 31,
      fill_timeout_reset: 65535,
      resv_window_reset: 255,
      reply_entries: 2,
      request_timer_width: 16,
      home_reply_buffers: 8,
      home_block_entries: 4,
      home_state_fills: 4
  };

  lnc_regs_tb #(.Cfg(OddCfg)) i_tb ();

endmodule
