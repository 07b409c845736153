// Recovery unit definitions

package anf_recov_pkg;

  // Work queued for the shared decoder, in decoder order
  typedef enum logic [2:0] {
    JOB_LEVEL2 = 3'd0,
    JOB_SWEEP  = 3'd1,
    JOB_SOFT   = 3'd2,
    JOB_PEER   = 3'd3,
    JOB_FAIL   = 3'd4
  } anf_recov_job_e;

  // Rows of the read a context waits for
  typedef enum logic [1:0] {
    ROWS_HARD  = 2'd0,
    ROWS_SWEEP = 2'd1,
    ROWS_LOWER = 2'd2,
    ROWS_UPPER = 2'd3
  } anf_recov_rows_e;

  // A job ends the ladder when no later step is enabled
  typedef struct packed {
    logic [anf_pkg::RECOV_W-1:0] context_id;
    anf_recov_job_e              kind;
    logic                        last;
  } anf_recov_job_t;

  // Min-sum decoders: one for every three contexts
  localparam int unsigned CONTEXTS_PER_DECODER = 3;

  localparam int unsigned SWEEP_BINS = 15;
  localparam int unsigned SWEEP_BIN_W = 14;
  localparam int unsigned STEP_W = 4;

  // LLR table at reset: the threshold-voltage table at the level-3 1% point
  // (sigma 0.444), 4 units per natural-log unit. Entry 0 is in the low bits.
  localparam logic [anf_pkg::LLR_ENTRIES-1:0][anf_pkg::LLR_W-1:0] LLR_RESET = {
    -6'sd18, 6'sd18, -6'sd25, 6'sd0, -6'sd6, 6'sd0, 6'sd0, 6'sd0, 6'sd6, 6'sd25
  };

endpackage
