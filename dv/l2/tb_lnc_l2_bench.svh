// Set-up of the directed L2 benches, included in each bench module after its imports

  localparam cfg_t Cfg = '{
      num_nodes: 8,
      num_homes: 2,
      io_present: 1'b1,
      num_frames: 8,
      mem_bytes_log2: 32,
      l2_sets: 4,
      l2_ways: 8,
      num_mshrs: 8,
      wb_entries: 4,
      filter_counters: 16384,
      home_trackers: 80,
      state_cache_entries: 512,
      mem_outstanding: 16,
      bridge_inflight: 16,
      retry_limit_reset: 8,
      fill_timeout_reset: 4096,
      resv_window_reset: 32,
      reply_entries: 2,
      request_timer_width: 16,
      home_reply_buffers: 8,
      home_block_entries: 4,
      home_state_fills: 4
  };
  localparam int unsigned Mshrs = 8;

  logic clk;
  logic rst_n;

  core_req_t core_req;
  core_rsp_t core_rsp;
  logic miss_valid;
  logic miss_ready;
  miss_req_t miss;
  logic fill_valid;
  logic fill_ready;
  fill_t fill;
  logic fill_done_valid;
  fill_done_t fill_done;
  logic probe_seen_valid;
  probe_seen_t probe_seen;
  logic snoop_cmd_valid;
  logic snoop_cmd_ready;
  snoop_cmd_t snoop_cmd;
  logic snoop_data_valid;
  logic snoop_data_ready;
  snoop_data_t snoop_data;
  logic dir_valid;
  logic dir_ready;
  dir_update_t dir;
  logic [1:0] handover;
  logic send_valid;
  logic send_ready;
  block_send_t send;
  line_data_t send_data;
  logic idle;
  logic [Mshrs-1:0] mshr_stale;
  snoop_lock_t [1:0] snoop_lock;
  logic reply_room;
  owed_t owed;
  reservation_t reservation;
  logic amo_done;
  logic sc_success;
  logic sc_failure;
  rt_cfg_t rt_cfg;
  node_power_ctrl_t power;
  logic flushed;
  logic cold_done;

  lnc_l2 #(
      .Cfg   (Cfg),
      .StopId(stop_id_t'(2))
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .core_req_i        (core_req),
      .core_rsp_o        (core_rsp),
      .miss_valid_o      (miss_valid),
      .miss_ready_i      (miss_ready),
      .miss_o            (miss),
      .fill_valid_i      (fill_valid),
      .fill_ready_o      (fill_ready),
      .fill_i            (fill),
      .mshr_stale_i      (mshr_stale),
      .fill_done_valid_o (fill_done_valid),
      .fill_done_o       (fill_done),
      .recalled_valid_o  (),
      .recalled_line_o   (),
      .probe_seen_valid_i(probe_seen_valid),
      .probe_seen_i      (probe_seen),
      .snoop_cmd_valid_i (snoop_cmd_valid),
      .snoop_cmd_ready_o (snoop_cmd_ready),
      .snoop_cmd_i       (snoop_cmd),
      .snoop_lock_i      (snoop_lock),
      .reply_room_o      (reply_room),
      .owed_o            (owed),
      .snoop_data_valid_o(snoop_data_valid),
      .snoop_data_ready_i(snoop_data_ready),
      .snoop_data_o      (snoop_data),
      .dir_update_valid_o(dir_valid),
      .dir_update_ready_i(dir_ready),
      .dir_update_o      (dir),
      .handover_i        (handover),
      .block_send_valid_o(send_valid),
      .block_send_ready_i(send_ready),
      .block_send_o      (send),
      .block_send_data_o (send_data),
      .reservation_o     (reservation),
      .amo_done_o        (amo_done),
      .sc_success_o      (sc_success),
      .sc_failure_o      (sc_failure),
      .rt_cfg_i          (rt_cfg),
      .power_i           (power),
      .flushed_o         (flushed),
      .cold_done_o       (cold_done),
      .idle_o            (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign rt_cfg = '{
          retry_limit: 8,
          fill_timeout: 16'd4096,
          resv_window: 8'd8,
          filter_enable: 1'b1
      };

  // Hand-over cycles follow the frame, as in the random bench
  logic [1:0] phase;

  assign handover = {phase == 2'd2, phase == 2'd1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= '0;
    else phase <= (phase == 2'd2) ? 2'd0 : phase + 2'd1;
  end

  int unsigned errors;
  longint unsigned cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Failed checks, named by the run of a bench that has several
  string run_name;

  task automatic fail(string message);
    errors++;
    if (run_name == "") $error("%0d: %s", cycle, message);
    else $error("%0d: %s: %s", cycle, run_name, message);
  endtask
