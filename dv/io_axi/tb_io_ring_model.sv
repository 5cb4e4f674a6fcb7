// Ring side of the DMA front-end test: line memory with random latency and order
module tb_io_ring_model #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    op_valid_i,
    output logic                    op_ready_o,
    input  lnc_io_pkg::line_op_t    op_i,
    output logic                    done_valid_o,
    output lnc_io_pkg::line_done_t  done_o,
    output logic                    buffer_read_o,
    output lnc_io_pkg::slot_index_t buffer_slot_o,
    input  lnc_io_pkg::line_write_t buffer_i
);

  import lnc_pkg::*;
  import tb_io_axi_pkg::*;

  localparam int unsigned NumSlots = Cfg.bridge_inflight;

  typedef struct {
    bit          valid;
    bit          write;
    line_addr_t  line;
    line_mask_t  mask;
    int unsigned ready_cycle;
    bit          data_valid;
    bit          data_requested;
    line_data_t  data;
  } flight_t;

  // Settings
  int unsigned ready_percent;
  int unsigned done_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned poison_permille;

  // Memory and the operations in flight
  line_data_t memory[line_addr_t];
  flight_t flight[NumSlots];
  int unsigned in_flight;
  int unsigned max_in_flight;
  int unsigned ops;
  int unsigned errors;
  int unsigned cycle;
  // Buffer reads: requested, seen by the front end, data back
  int unsigned request_slot_q;
  bit request_q;
  int unsigned capture_slot_q;
  bit capture_q;

  initial begin
    if (!$value$plusargs("op_ready_percent=%d", ready_percent)) ready_percent = 80;
    if (!$value$plusargs("done_percent=%d", done_percent)) done_percent = 70;
    if (!$value$plusargs("latency_min=%d", latency_min)) latency_min = 2;
    if (!$value$plusargs("latency_max=%d", latency_max)) latency_max = 40;
    if (!$value$plusargs("poison_permille=%d", poison_permille)) poison_permille = 0;
    max_in_flight = 0;
    ops = 0;
    errors = 0;
    cycle = 0;
  end

  function automatic line_data_t read_line(line_addr_t line);
    return memory.exists(line) ? memory[line] : initial_line(line);
  endfunction

  // Accept, check and record one operation
  task automatic take_op();
    int unsigned slot;
    slot = int'(op_i.slot);
    ops++;
    if (slot >= NumSlots) begin
      errors++;
      $error("ring: operation in slot %0d, only %0d slots", slot, NumSlots);
      return;
    end
    if (flight[slot].valid) begin
      errors++;
      $error("ring: slot %0d issued again while in flight", slot);
    end
    if (!map_in_memory(
            Cfg.mem_bytes_log2, address_t'(op_i.line) << LineOffsetWidth
        ) || map_in_state(
            Cfg.mem_bytes_log2, address_t'(op_i.line) << LineOffsetWidth
        )) begin
      errors++;
      $error("ring: operation to line %h outside memory or in the state region", op_i.line);
    end
    if (!op_i.write && op_i.mask != '0) begin
      errors++;
      $error("ring: read operation with mask %h", op_i.mask);
    end
    for (int other = 0; other < NumSlots; other++) begin
      if (flight[other].valid && flight[other].line == op_i.line &&
          (flight[other].write || op_i.write)) begin
        errors++;
        $error("ring: slot %0d (%s) and slot %0d (%s) in flight on line %h", other,
               flight[other].write ? "write" : "read", slot, op_i.write ? "write" : "read",
               op_i.line);
      end
    end
    flight[slot].valid = 1'b1;
    flight[slot].write = op_i.write;
    flight[slot].line = op_i.line;
    flight[slot].mask = op_i.mask;
    flight[slot].ready_cycle = cycle + $urandom_range(latency_max, latency_min);
    flight[slot].data_valid = !op_i.write;
    flight[slot].data_requested = !op_i.write;
    in_flight++;
    if (in_flight > max_in_flight) max_in_flight = in_flight;
    if (in_flight > NumSlots) begin
      errors++;
      $error("ring: %0d operations in flight", in_flight);
    end
  endtask

  // Complete one operation: reads sample memory now, writes apply their mask
  task automatic complete(int unsigned slot);
    line_data_t data;
    logic error;
    error = poisoned(poison_permille, flight[slot].line);
    data  = read_line(flight[slot].line);
    if (flight[slot].write) begin
      if (!error) begin
        for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
          if (flight[slot].mask[byte_index]) begin
            data[byte_index*8+:8] = flight[slot].data[byte_index*8+:8];
          end
        end
        memory[flight[slot].line] = data;
      end
      data = '0;
    end else if (error) begin
      for (int word = 0; word < 16; word++) data[word*32+:32] = $urandom;
    end
    done_valid_o <= 1'b1;
    done_o.slot  <= lnc_io_pkg::slot_index_t'(slot);
    done_o.error <= error;
    done_o.data  <= data;
    flight[slot].valid = 1'b0;
    in_flight--;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < NumSlots; slot++) flight[slot].valid = 1'b0;
      in_flight = 0;
      op_ready_o <= 1'b0;
      done_valid_o <= 1'b0;
      buffer_read_o <= 1'b0;
      request_q = 1'b0;
      capture_q = 1'b0;
    end else begin
      int candidates[$];
      cycle++;

      // Write data of the read that the front end took at the last edge
      if (capture_q) begin
        if (buffer_i.mask != flight[capture_slot_q].mask) begin
          errors++;
          $error("ring: buffer mask %h for slot %0d, operation mask %h", buffer_i.mask,
                 capture_slot_q, flight[capture_slot_q].mask);
        end
        flight[capture_slot_q].data = buffer_i.data;
        flight[capture_slot_q].data_valid = 1'b1;
      end
      capture_q = request_q;
      capture_slot_q = request_slot_q;
      request_q = 1'b0;

      if (op_valid_i && op_ready_o) take_op();

      // Completions: any ready slot at random
      done_valid_o <= 1'b0;
      candidates.delete();
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (flight[slot].valid && flight[slot].data_valid && cycle >= flight[slot].ready_cycle) begin
          candidates.push_back(slot);
        end
      end
      if (candidates.size() > 0 && $urandom_range(99) < done_percent) begin
        complete(candidates[$urandom_range(candidates.size()-1)]);
      end

      // One buffer read a cycle for a write still waiting for its data
      buffer_read_o <= 1'b0;
      candidates.delete();
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (flight[slot].valid && !flight[slot].data_requested) candidates.push_back(slot);
      end
      if (candidates.size() > 0 && $urandom_range(99) < 60) begin
        request_slot_q = candidates[$urandom_range(candidates.size()-1)];
        request_q = 1'b1;
        flight[request_slot_q].data_requested = 1'b1;
        buffer_read_o <= 1'b1;
        buffer_slot_o <= lnc_io_pkg::slot_index_t'(request_slot_q);
      end

      op_ready_o <= $urandom_range(99) < ready_percent;
    end
  end

endmodule
