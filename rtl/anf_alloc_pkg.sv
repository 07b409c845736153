// Write allocator types

package anf_alloc_pkg;
  import anf_pkg::*;

  localparam int unsigned STREAMS = 2;
  localparam int unsigned ACCS = 2;
  localparam int unsigned INDEX_W = 5;
  localparam int unsigned LAST_INDEX = SLOTS_PER_DIE_WL - 1;
  localparam int unsigned GROWN_ENTRIES = 64;
  localparam int unsigned LOST_ENTRIES = 16;
  localparam int unsigned WRITTEN_W = 10;

  typedef enum logic [1:0] {
    SB_FREE    = 2'd0,
    SB_OPEN    = 2'd1,
    SB_CLOSED  = 2'd2,
    SB_RETIRED = 2'd3
  } anf_sb_state_e;

  // Superblock table entry, laid out as in the table window
  typedef struct packed {
    logic [WRITTEN_W-1:0] written;
    anf_stream_e          stream;
    anf_sb_state_e        state;
  } anf_sb_entry_t;

  // Kept per job from creation until its id is freed
  typedef struct packed {
    anf_job_kind_e      kind;
    anf_stream_e        stream;
    logic               acc;
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
    logic [WL_W-1:0]    wordline;
    logic [INDEX_W-1:0] owners;
  } anf_alloc_job_rec_t;

  // Change of the allocated but uncommitted slots of a superblock
  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic               decrement;
    logic [INDEX_W-1:0] amount;
  } anf_alloc_count_t;

  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [DIE_W-1:0]   die;
    logic [WL_W-1:0]    xor_wordline;
    logic [WL_W-1:0]    first_wordline;
    logic               timeout;
  } anf_alloc_grown_t;

  // Page is wordline * 3 + level, and the slot order index is level * 8 + plane * 4 + slot
  function automatic logic [PPA_W-1:0] slot_ppa(logic [BLOCK_W-1:0] block,
                                                logic [WL_W-1:0] wordline, logic [DIE_W-1:0] die,
                                                logic [INDEX_W-1:0] index);
    anf_ppa_t ppa;
    ppa.block = block;
    ppa.page  = (PAGE_W'(wordline) << 1) + PAGE_W'(wordline) + PAGE_W'(index[4:3]);
    ppa.plane = index[2];
    ppa.slot  = index[1:0];
    ppa.die   = die;
    return ppa;
  endfunction

  function automatic logic is_owner(anf_owner_e owner);
    return owner == OWN_HOST || owner == OWN_GC;
  endfunction

endpackage
