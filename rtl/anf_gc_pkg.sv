// GC shared definitions

package anf_gc_pkg;

  localparam int unsigned GC_VALID_W = 24;
  localparam int unsigned GC_ERASE_W = 16;
  localparam int unsigned GC_READS_W = 24;
  localparam int unsigned GC_FLAGGED_BIT = 32;
  localparam int unsigned GC_PARKED_BIT = 33;

  // Reads counted by one count-table update
  localparam int unsigned GC_AMOUNT_W = 7;

  // Operations of the count-table pipeline
  typedef enum logic [3:0] {
    OP_NONE,
    OP_VC,
    OP_REFRESH,
    OP_SET_VALID,
    OP_SET_ERASE,
    OP_SET_PARKED,
    OP_GET_VALID,
    OP_GET_ERASE,
    OP_GET_READS,
    OP_CHECK,
    OP_MARK,
    OP_PARK,
    OP_ERASED
  } anf_gc_count_op_e;

endpackage
