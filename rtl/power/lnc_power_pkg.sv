// Power manager states and the report it gives the register block
package lnc_power_pkg;

  // State of one node as software sees it
  typedef enum logic [2:0] {
    PowerOn       = 3'd0,
    PowerDraining = 3'd1,
    PowerFlushing = 3'd2,
    PowerOff      = 3'd3,
    PowerWaking   = 3'd4
  } power_state_e;

  // Progress of the current sequence and one-cycle completion pulses
  typedef struct packed {
    power_state_e state;
    logic         drained;
    logic         flushed;
    logic         windows_closed;
    logic         cold_done;
    logic         off_done;
    logic         on_done;
  } power_report_t;

endpackage
