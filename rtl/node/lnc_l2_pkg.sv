// Types shared by the L2 pipeline and its tables
package lnc_l2_pkg;

  // Outcome of a core request's pass through the pipeline
  typedef enum logic [1:0] {
    OutcomeRespond = 2'd0,
    OutcomePark    = 2'd1,
    OutcomeRetry   = 2'd2,
    OutcomeMiss    = 2'd3
  } outcome_e;

  // Pipeline operations
  typedef enum logic [2:0] {
    OpNone    = 3'd0,
    OpSnoop   = 3'd1,
    OpRelease = 3'd2,
    OpFill    = 3'd3,
    OpCore    = 3'd4,
    OpScan    = 3'd5,
    OpWalk    = 3'd6
  } op_e;

endpackage
