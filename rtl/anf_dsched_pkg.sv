// Die scheduler internal types

package anf_dsched_pkg;
  import anf_pkg::*;

  localparam int unsigned GROUP_ID_W = 8;
  localparam int unsigned COUNT_W = OP_W + 1;
  localparam int unsigned OFFSET_W = 5;

  // Read as kept in the op pool. Host and GC reads leave the recovery fields zero.
  typedef struct packed {
    logic [STG_SLOT_W-1:0] stg_slot;
    logic [1:0]            cw_index;
    logic                  parity;
    logic                  raw_only;
    logic                  peer;
    anf_read_req_t         req;
  } anf_dsched_read_t;

  localparam int unsigned PAYLOAD_W = $bits(anf_dsched_read_t);

  // Group fields that joins and pops change. Ids are at their full-size width.
  typedef struct packed {
    logic [OP_W-1:0]    tail;
    logic [COUNT_W-1:0] count;
    logic [1:0]         planes;
  } anf_dsched_group_state_t;

  // Requests that take an op from the pool
  typedef enum logic [1:0] {
    INTAKE_READ  = 2'd0,
    INTAKE_JOB   = 2'd1,
    INTAKE_ERASE = 2'd2,
    INTAKE_RECOV = 2'd3
  } anf_dsched_intake_e;

  // Request on its way into the pool, with the key fields of a read
  typedef struct packed {
    anf_dsched_intake_e   kind;
    logic [DIE_W-1:0]     die;
    logic [PAYLOAD_W-1:0] payload;
    anf_read_class_e      rclass;
    logic [BLOCK_W-1:0]   block;
    logic [PAGE_W-1:0]    page;
    logic                 plane;
    logic [SLOT_W-1:0]    slot;
    logic [OWNER_W-1:0]   owner;
    logic [OFFSET_W-1:0]  offset;
    logic [JOB_W-1:0]     job;
    logic                 job_ready;
  } anf_dsched_intake_t;

  // GC and recovery groups reserve their staging slots up front, so they are capped
  localparam int unsigned RESERVE_MAX = 8;
  localparam int unsigned RESERVE_W = 4;

  typedef enum logic [2:0] {
    SVC_ISSUE_READ = 3'd0,
    SVC_ISSUE_GC = 3'd1,
    SVC_POP_GROUP = 3'd2,
    SVC_POP_PROG = 3'd3,
    SVC_POP_ERASE = 3'd4,
    SVC_ISSUE_RECOV = 3'd5,
    SVC_REQUEUE = 3'd6
  } anf_dsched_svc_e;

  // Queue state of one die as the pool sees it
  typedef struct packed {
    logic [GROUP_ID_W-1:0] read_tail;
    logic read;
    logic recov;
    logic gc;
    logic prog;
    logic erase;
    logic aged_gc;
    logic aged_prog;
    logic aged_erase;
  } anf_dsched_queue_t;

  typedef struct packed {
    anf_dsched_svc_e       kind;
    logic [DIE_W-1:0]      die;
    logic [GROUP_ID_W-1:0] group;
  } anf_dsched_svc_req_t;

  // Group handed back by a die that gives way. A live group still holds
  // unpopped ops in the pool. A group whose last op was popped has been
  // released, so the pool opens a new one from the key and planes.
  typedef struct packed {
    logic [DIE_W-1:0]      die;
    logic [GROUP_ID_W-1:0] group;
    logic                  live;
    logic                  op_valid;
    logic [OP_W-1:0]       op;
    anf_read_class_e       rclass;
    logic [OWNER_W-1:0]    owner;
    logic [BLOCK_W-1:0]    block;
    logic [PAGE_W-1:0]     page;
    logic [OFFSET_W-1:0]   offset;
    logic [1:0]            planes;
  } anf_dsched_requeue_t;

  // Issue answers carry the group, pops carry the op and its payload
  typedef struct packed {
    anf_dsched_svc_e       kind;
    logic [DIE_W-1:0]      die;
    logic [GROUP_ID_W-1:0] group;
    anf_read_class_e       rclass;
    logic [OWNER_W-1:0]    owner;
    logic [BLOCK_W-1:0]    block;
    logic [PAGE_W-1:0]     page;
    logic [1:0]            planes;
    logic [OFFSET_W-1:0]   offset;
    logic [COUNT_W-1:0]    count;
    logic [OP_W-1:0]       op;
    logic [PAYLOAD_W-1:0]  payload;
  } anf_dsched_svc_rsp_t;

  typedef struct packed {
    logic [DIE_W-1:0]   die;
    anf_stg_alloc_req_t req;
  } anf_dsched_stg_req_t;

  typedef struct packed {
    logic [DIE_W-1:0]      die;
    logic                  gc;
    logic [STG_SLOT_W-1:0] stg_slot;
  } anf_dsched_grant_t;

  // Read queues of a die
  typedef enum logic [1:0] {
    ISSUE_READ  = 2'd0,
    ISSUE_GC    = 2'd1,
    ISSUE_RECOV = 2'd2
  } anf_dsched_issue_e;

  // Die context states
  typedef enum logic [5:0] {
    DIE_RESET,
    DIE_RESET_DONE,
    DIE_RESET_BUSY,
    DIE_IDLE,
    DIE_READ_ISSUE,
    DIE_READ_ISSUE_WAIT,
    DIE_READ_RESERVE,
    DIE_READ_CMD,
    DIE_READ_DONE,
    DIE_READ_BUSY,
    DIE_CACHE_DECIDE,
    DIE_PEEK,
    DIE_PEEK_WAIT,
    DIE_CACHE_CMD,
    DIE_CACHE_DONE,
    DIE_CACHE_BUSY,
    DIE_OUT_POP,
    DIE_OUT_POP_WAIT,
    DIE_OUT_STAGE,
    DIE_OUT_GRANT,
    DIE_OUT_CMD,
    DIE_OUT_WAIT,
    DIE_FAIL_SEND,
    DIE_REQUEUE,
    DIE_REQUEUE_WAIT,
    DIE_PROG_POP,
    DIE_PROG_POP_WAIT,
    DIE_PROG_START,
    DIE_PROG_CMD,
    DIE_PROG_DONE,
    DIE_PROG_BUSY,
    DIE_DROP_CMD,
    DIE_DROP_DONE,
    DIE_ERASE_POP,
    DIE_ERASE_POP_WAIT,
    DIE_ERASE_CMD,
    DIE_ERASE_DONE,
    DIE_ERASE_BUSY,
    DIE_SUSPEND_CMD,
    DIE_SUSPEND_DONE,
    DIE_SUSPEND_BUSY,
    DIE_RESUME_CMD,
    DIE_RESUME_DONE,
    DIE_STATUS_CMD,
    DIE_STATUS_DONE,
    DIE_REPORT
  } anf_dsched_state_e;

  // Operation a die context holds
  typedef enum logic [1:0] {
    KIND_NONE  = 2'd0,
    KIND_READ  = 2'd1,
    KIND_PROG  = 2'd2,
    KIND_ERASE = 2'd3
  } anf_dsched_kind_e;

  typedef struct packed {
    logic die_timeout;
    logic prog_fail;
    logic erase_fail;
  } anf_dsched_events_t;

endpackage
