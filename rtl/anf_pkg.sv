// Arezzo-NFC shared definitions

// Shared constants: every build reads a different subset of them
/* verilator lint_off UNUSEDPARAM */
package anf_pkg;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned channels;
    int unsigned ces;
    int unsigned planes;
    int unsigned blocks;
    int unsigned wordlines;
    int unsigned cmd_slots;
    int unsigned cam_entries;
    int unsigned map_sets;
    int unsigned map_ways;
    int unsigned mshrs;
    int unsigned stage_slots;
    int unsigned accs_per_stream;
    int unsigned recov_contexts;
    int unsigned raw_pool_cw;
    int unsigned prog_jobs;
    int unsigned die_ops;
  } anf_cfg_t;

  localparam anf_cfg_t ANF_CFG_FULL = '{
      channels: 8,
      ces: 8,
      planes: 2,
      blocks: 4096,
      wordlines: 512,
      cmd_slots: 1024,
      cam_entries: 1024,
      map_sets: 8192,
      map_ways: 4,
      mshrs: 32,
      stage_slots: 64,
      accs_per_stream: 2,
      recov_contexts: 8,
      raw_pool_cw: 24,
      prog_jobs: 256,
      die_ops: 1024
  };

  localparam anf_cfg_t ANF_CFG_CI = '{
      channels: 2,
      ces: 4,
      planes: 2,
      blocks: 16,
      wordlines: 8,
      cmd_slots: 1024,
      cam_entries: 1024,
      map_sets: 64,
      map_ways: 4,
      mshrs: 32,
      stage_slots: 64,
      accs_per_stream: 2,
      recov_contexts: 4,
      raw_pool_cw: 8,
      prog_jobs: 64,
      die_ops: 256
  };

  // Reduced size for the layout of units past 40,000 cells at the CI size
  localparam anf_cfg_t ANF_CFG_LAYOUT = '{
      channels: 1,
      ces: 2,
      planes: 2,
      blocks: 16,
      wordlines: 8,
      cmd_slots: 256,
      cam_entries: 256,
      map_sets: 64,
      map_ways: 4,
      mshrs: 4,
      stage_slots: 16,
      accs_per_stream: 2,
      recov_contexts: 4,
      raw_pool_cw: 8,
      prog_jobs: 16,
      die_ops: 32
  };

  // Each helper reads only the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned cfg_dies(anf_cfg_t cfg);
    return cfg.channels * cfg.ces;
  endfunction

  function automatic int unsigned cfg_channel_bits(anf_cfg_t cfg);
    return (cfg.channels <= 1) ? 1 : $clog2(cfg.channels);
  endfunction

  // ---------------------------------------------------------------------------
  // Field widths (fixed at the full size, so every message has one layout)
  // ---------------------------------------------------------------------------

  localparam int unsigned LPN_W = 32;
  localparam int unsigned PPA_W = 32;
  localparam int unsigned BLOCK_W = 12;
  localparam int unsigned PAGE_W = 11;
  localparam int unsigned WL_W = 10;
  localparam int unsigned DIE_W = 6;
  localparam int unsigned CH_W = 3;
  localparam int unsigned CE_W = 3;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned FE_TAG_W = 16;
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned CMD_SLOT_W = 10;
  localparam int unsigned OWNER_W = 10;
  localparam int unsigned STG_SLOT_W = 6;
  localparam int unsigned JOB_W = 8;
  localparam int unsigned OP_W = 10;
  localparam int unsigned EPOCH_W = 3;
  localparam int unsigned EPOCHS = 1 << EPOCH_W;
  localparam int unsigned SEQ_W = 62;
  localparam int unsigned ERRCNT_W = 14;
  localparam int unsigned TIMER_W = 24;

  // Codeword and page geometry
  localparam int unsigned CIRC = 128;
  localparam int unsigned INFO_CIRCS = 65;
  localparam int unsigned PARITY_CIRCS = 7;
  localparam int unsigned CW_CIRCS = INFO_CIRCS + PARITY_CIRCS;
  localparam int unsigned INFO_BITS = INFO_CIRCS * CIRC;
  localparam int unsigned CW_BITS = CW_CIRCS * CIRC;
  localparam int unsigned USER_BYTES = 1024;
  localparam int unsigned TAG_BYTES = 16;
  localparam int unsigned CW_PER_SLOT = 4;
  localparam int unsigned SLOTS_PER_PAGE = 4;
  localparam int unsigned CW_PER_PAGE = 16;
  localparam int unsigned LEVELS = 3;
  localparam int unsigned SLOTS_PER_DIE_WL = 24;
  localparam int unsigned CW_PER_DIE_WL = SLOTS_PER_DIE_WL * CW_PER_SLOT;
  localparam int unsigned PHY_W = 32;
  localparam int unsigned BEATS_PER_CW = CW_BITS / PHY_W;
  localparam int unsigned PAGE_BYTES = 18592;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned DATA_BEATS_PER_CW = USER_BYTES * 8 / DATA_W;
  localparam int unsigned MAP_DATA_W = 128;
  localparam int unsigned FRAME_CYCLES = 288;
  localparam int unsigned FRAME_PHASE = 36;

  // Special values
  localparam logic [LPN_W-1:0] LPN_PAD = 32'hFFFF_FFFF;
  localparam logic [PPA_W-1:0] PPA_UNMAPPED = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // Addresses and tag
  // ---------------------------------------------------------------------------

  // Die number: channel in the low bits, chip enable above
  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [PAGE_W-1:0]  page;
    logic               plane;
    logic [SLOT_W-1:0]  slot;
    logic [DIE_W-1:0]   die;
  } anf_ppa_t;

  // Bytes 0-3 LPN, 4-11 {seq, cw_index} little-endian, 12-15 CRC
  typedef struct packed {
    logic [31:0]      crc;
    logic [SEQ_W-1:0] seq;
    logic [1:0]       cw_index;
    logic [LPN_W-1:0] lpn;
  } anf_tag_t;

  function automatic logic [CH_W-1:0] die_channel(anf_cfg_t cfg, logic [DIE_W-1:0] die);
    return CH_W'(die & DIE_W'(cfg.channels - 1));
  endfunction

  function automatic logic [CE_W-1:0] die_ce(anf_cfg_t cfg, logic [DIE_W-1:0] die);
    return CE_W'(die >> cfg_channel_bits(cfg));
  endfunction

  // TLC level of a page (page mod 3), summing base-4 digits because 4 mod 3 is 1
  function automatic logic [1:0] page_level(logic [PAGE_W-1:0] page);
    logic [4:0] digits;
    logic [2:0] folded;
    logic [2:0] last;
    digits = 5'(page[1:0]) + 5'(page[3:2]) + 5'(page[5:4]) + 5'(page[7:6]) + 5'(page[9:8])
        + 5'(page[10]);
    folded = 3'(digits[1:0]) + 3'(digits[3:2]) + 3'(digits[4]);
    last = 3'(folded[1:0]) + 3'(folded[2]);
    case (last)
      3'd3: return 2'd0;
      3'd4: return 2'd1;
      default: return last[1:0];
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Front-end command interface (defaults of the top's type parameters)
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    OP_READ  = 3'd0,
    OP_WRITE = 3'd1,
    OP_TRIM  = 3'd2,
    OP_FLUSH = 3'd3
  } anf_opcode_e;

  typedef enum logic [2:0] {
    ST_OK             = 3'd0,
    ST_INVALID        = 3'd1,
    ST_UNCORRECTABLE  = 3'd2,
    ST_DATA_INTEGRITY = 3'd3,
    ST_BUS_ERROR      = 3'd4
  } anf_status_e;

  typedef struct packed {
    logic [ADDR_W-1:0]   addr;
    logic [LPN_W-1:0]    lpn;
    logic [FE_TAG_W-1:0] tag;
    logic [2:0]          op;
  } anf_req_t;

  typedef struct packed {
    anf_status_e         status;
    logic [FE_TAG_W-1:0] tag;
  } anf_rsp_t;

  // ---------------------------------------------------------------------------
  // PHY, one per channel
  // ---------------------------------------------------------------------------

  // One word per cycle while phy_tx_valid is high. PHY_DOUT asks the die for
  // one 32-bit data-out word, returned on the receive side in order.
  typedef enum logic [1:0] {
    PHY_CMD  = 2'd0,
    PHY_ADDR = 2'd1,
    PHY_DIN  = 2'd2,
    PHY_DOUT = 2'd3
  } anf_phy_kind_e;

  typedef struct packed {
    anf_phy_kind_e    kind;
    logic [CE_W-1:0]  ce;
    logic [PHY_W-1:0] data;
  } anf_phy_tx_t;

  localparam int unsigned PHY_RX_LATENCY_MAX = 8;

  // ---------------------------------------------------------------------------
  // Policy registers and table windows
  // ---------------------------------------------------------------------------

  // ONFI gaps in core cycles
  typedef struct packed {
    logic [7:0] t_wb;
    logic [7:0] t_whr;
    logic [7:0] t_adl;
    logic [7:0] t_ccs;
    logic [7:0] t_rhw;
    logic [7:0] t_rr;
    logic [7:0] t_feat;
  } anf_onfi_timing_t;

  typedef struct packed {
    logic                intake_enable;
    logic [LPN_W-1:0]    lpn_capacity;
    logic [ADDR_W-1:0]   map_base;
    logic                map_clean_start;
    logic [TIMER_W-1:0]  fill_timeout;
    logic [BLOCK_W-1:0]  gc_start_free;
    logic [BLOCK_W-1:0]  gc_stop_free;
    logic [BLOCK_W-1:0]  host_stall_free;
    logic [BLOCK_W-1:0]  gc_reserved;
    logic [TIMER_W-1:0]  timeout_read;
    logic [TIMER_W-1:0]  timeout_prog;
    logic [TIMER_W-1:0]  timeout_erase;
    logic [TIMER_W-1:0]  timeout_reset;
    logic                suspend_enable;
    logic [TIMER_W-1:0]  resume_window;
    logic [7:0]          suspend_budget;
    logic [TIMER_W-1:0]  age_limit;
    anf_onfi_timing_t    onfi;
    logic [STG_SLOT_W:0] stg_min_host_read;
    logic [STG_SLOT_W:0] stg_min_host_write;
    logic [STG_SLOT_W:0] stg_min_gc;
    logic [STG_SLOT_W:0] stg_min_recov;
    logic [4:0]          bf_max_iter;
    logic [7:0]          gc_wear_weight;
    logic [TIMER_W-1:0]  read_disturb_limit;
    logic [ERRCNT_W-1:0] refresh_error_limit;
    logic [4:0]          ms_hard_max_iter;
    logic [4:0]          ms_soft_max_iter;
    logic [3:0]          recov_step_enable;
    logic [4:0]          sweep_offsets;
    logic [2:0]          ms_offset;
    logic [TIMER_W-1:0]  rebuild_wait_limit;
  } anf_policy_t;

  // Table windows: regs broadcasts writes and read requests, the owner answers
  typedef enum logic [3:0] {
    TBL_BAD_DIE   = 4'd0,
    TBL_SB_STATE  = 4'd1,
    TBL_SEQ       = 4'd2,
    TBL_CHAN_OP   = 4'd3,
    TBL_VALID_CNT = 4'd4,
    TBL_ERASE_CNT = 4'd5,
    TBL_READ_CNT  = 4'd6,
    TBL_LLR       = 4'd7,
    TBL_GROWN     = 4'd8
  } anf_table_e;

  typedef struct packed {
    anf_table_e  table_id;
    logic [15:0] index;
    logic [63:0] data;
  } anf_tbl_wr_t;

  typedef struct packed {
    anf_table_e  table_id;
    logic [15:0] index;
  } anf_tbl_rd_t;

  // Channel opcode and feature table entries (TBL_CHAN_OP index)
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned TBL_SOURCES = 4;
  localparam int unsigned TS_ALLOC = 0;
  localparam int unsigned TS_ENC = 1;
  localparam int unsigned TS_GC = 2;
  localparam int unsigned TS_RECOV = 3;
  localparam int unsigned CHAN_TBL_ENTRIES = 64;
  localparam int unsigned CT_PREFIX_LOWER = 0;
  localparam int unsigned CT_PREFIX_MIDDLE = 1;
  localparam int unsigned CT_PREFIX_UPPER = 2;
  localparam int unsigned CT_PROG_SUSPEND = 3;
  localparam int unsigned CT_PROG_RESUME = 4;
  localparam int unsigned CT_ERASE_SUSPEND = 5;
  localparam int unsigned CT_ERASE_RESUME = 6;
  localparam int unsigned CT_PROG_LEVEL_CONFIRM = 7;
  localparam int unsigned CT_FEAT_OFFSET_LOWER = 8;
  localparam int unsigned CT_FEAT_OFFSET_MIDDLE = 9;
  localparam int unsigned CT_FEAT_OFFSET_UPPER = 10;
  localparam int unsigned CT_OFFSET_DEFAULT = 11;
  localparam int unsigned CT_OFFSET_VALUES = 16;

  // Block events for counters, error log and interrupt
  typedef struct packed {
    logic map_fatal;
    logic prog_fail;
    logic erase_fail;
    logic die_timeout;
    logic uncorrectable;
    logic exit_crc;
    logic bus_error;
  } anf_events_t;

  // GC state for GC_STATUS
  typedef enum logic [2:0] {
    GC_IDLE   = 3'd0,
    GC_SELECT = 3'd1,
    GC_MOVE   = 3'd2,
    GC_GUARD  = 3'd3,
    GC_ERASE  = 3'd4
  } anf_gc_state_e;

  typedef struct packed {
    logic               running;
    anf_gc_state_e      state;
    logic [BLOCK_W-1:0] victim;
    logic [15:0]        erased;
    logic [15:0]        parked;
  } anf_gc_status_t;

  // Count-table requests of the GC control
  typedef enum logic [1:0] {
    GC_OP_CHECK  = 2'd0,
    GC_OP_MARK   = 2'd1,
    GC_OP_PARK   = 2'd2,
    GC_OP_ERASED = 2'd3
  } anf_gc_op_e;

  // ---------------------------------------------------------------------------
  // Command queue and map
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MAP_LOOKUP = 2'd0,
    MAP_UPDATE = 2'd1,
    MAP_EPOCH  = 2'd2
  } anf_map_kind_e;

  // Update: compare-and-swap, match_any for host writes and trims
  typedef struct packed {
    anf_map_kind_e      kind;
    logic [OWNER_W-1:0] id;
    logic [LPN_W-1:0]   lpn;
    logic               match_any;
    logic [PPA_W-1:0]   expect_ppa;
    logic [PPA_W-1:0]   new_ppa;
  } anf_map_req_t;

  // Lookup: ppa is the current entry. Update: ppa is the old entry.
  typedef struct packed {
    anf_map_kind_e      kind;
    logic [OWNER_W-1:0] id;
    logic               swapped;
    logic [PPA_W-1:0]   ppa;
    logic [EPOCH_W-1:0] epoch;
  } anf_map_rsp_t;

  // Every successful swap, for the valid counts
  typedef struct packed {
    logic [PPA_W-1:0] old_ppa;
    logic [PPA_W-1:0] new_ppa;
  } anf_vc_update_t;

  // ---------------------------------------------------------------------------
  // Allocation and programs
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    OWN_HOST   = 2'd0,
    OWN_GC     = 2'd1,
    OWN_PAD    = 2'd2,
    OWN_PARITY = 2'd3
  } anf_owner_e;

  typedef enum logic {
    STREAM_HOST = 1'b0,
    STREAM_GC   = 1'b1
  } anf_stream_e;

  // Host owner id is the command slot, GC owner id is its staging slot
  typedef struct packed {
    anf_owner_e         owner;
    logic [OWNER_W-1:0] id;
    logic [LPN_W-1:0]   lpn;
  } anf_alloc_req_t;

  // Slot programmed (ok) or given up (not ok), to its owner
  typedef struct packed {
    anf_owner_e         owner;
    logic [OWNER_W-1:0] id;
    logic [LPN_W-1:0]   lpn;
    logic [PPA_W-1:0]   ppa;
    logic               ok;
  } anf_slot_done_t;

  typedef enum logic [1:0] {
    JOB_DATA   = 2'd0,
    JOB_PARITY = 2'd1,
    JOB_XOROUT = 2'd2
  } anf_job_kind_e;

  typedef struct packed {
    logic [JOB_W-1:0]   job;
    anf_job_kind_e      kind;
    anf_stream_e        stream;
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
    logic [WL_W-1:0]    wordline;
    logic               ready;
  } anf_prog_job_t;

  typedef struct packed {
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
  } anf_erase_job_t;

  // Stripe record of one wordline of a superblock, answered by anf_alloc.
  // members are the dies that hold data or parity in that stripe, xored_out
  // the members whose data was XORed out after a program failure (they count
  // as zero in a rebuild). open is set until the parity program has passed.
  localparam int unsigned DIES_MAX = 1 << DIE_W;

  typedef struct packed {
    logic [BLOCK_W-1:0] block;
    logic [WL_W-1:0]    wordline;
  } anf_stripe_query_t;

  typedef struct packed {
    logic [DIES_MAX-1:0] members;
    logic [DIES_MAX-1:0] xored_out;
    logic [DIE_W-1:0]    parity_die;
    logic                open;
    logic                written;
    logic                no_parity;
    // Open stripe only: members whose program of this wordline passed, and the
    // stream accumulator that holds the running parity
    logic [DIES_MAX-1:0] programmed;
    anf_stream_e         stream;
    logic                acc;
  } anf_stripe_info_t;

  // Read of one codeword position of a stream accumulator, for the rebuild
  // of an open stripe. A read without data returns only the entry's record.
  localparam int unsigned CW_POS_W = $clog2(CW_PER_DIE_WL);

  typedef struct packed {
    anf_stream_e         stream;
    logic                acc;
    logic [CW_POS_W-1:0] position;
    logic                data;
  } anf_acc_rd_t;

  // Record of the entry: the stripe it holds (block and first page of the
  // wordline), the dies whose information it contains, and its tag sum
  typedef struct packed {
    logic                valid;
    logic [BLOCK_W-1:0]  block;
    logic [PAGE_W-1:0]   page;
    logic [DIES_MAX-1:0] members;
    anf_tag_t            tag;
  } anf_acc_rsp_t;

  // timeout marks a program failed by a die timeout rather than by its status
  typedef struct packed {
    logic [JOB_W-1:0] job;
    logic             pass;
    logic             timeout;
  } anf_job_done_t;

  typedef struct packed {
    logic [DIE_W-1:0]   die;
    logic [BLOCK_W-1:0] block;
    logic               pass;
  } anf_erase_done_t;

  // Pad the open die-wordlines of a stream
  typedef struct packed {anf_stream_e stream;} anf_flush_t;

  // A job named by its id: data in started, parity job made ready
  typedef struct packed {logic [JOB_W-1:0] job;} anf_job_ref_t;

  // One slot of a started job, in data-in order, from alloc through stage to enc
  typedef struct packed {
    logic [JOB_W-1:0]   job;
    logic [4:0]         index;
    anf_owner_e         owner;
    logic [OWNER_W-1:0] id;
    logic [LPN_W-1:0]   lpn;
    logic [PPA_W-1:0]   ppa;
    anf_stream_e        stream;
    logic               acc;
    logic               acc_first;
    logic               xor_out;
  } anf_fetch_req_t;

  typedef struct packed {
    anf_fetch_req_t        fetch;
    logic [STG_SLOT_W-1:0] stg_slot;
    logic                  fetch_error;
  } anf_enc_slot_t;

  // Encoder to channel, one codeword word per beat
  typedef struct packed {
    logic [PHY_W-1:0] data;
    logic             last;
  } anf_cw_beat_t;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    RC_HOST  = 2'd0,
    RC_GC    = 2'd1,
    RC_RECOV = 2'd2
  } anf_read_class_e;

  typedef struct packed {
    anf_read_class_e    rclass;
    logic [OWNER_W-1:0] owner;
    logic [LPN_W-1:0]   lpn;
    logic [PPA_W-1:0]   ppa;
  } anf_read_req_t;

  // Travels with each codeword from anf_chan through anf_bf to anf_stage.
  // A recovery read names its context in owner. raw_only sends its raw bits
  // to that context without a level-1 decode. peer marks a stripe-rebuild read
  // of another member for that context: its LPN is unknown, so only the CRC
  // (data) or the syndrome (parity) decides, and its decoded information goes
  // back to the rebuild instead of staging.
  typedef struct packed {
    anf_read_class_e       rclass;
    logic [OWNER_W-1:0]    owner;
    logic [OP_W-1:0]       op;
    logic [STG_SLOT_W-1:0] stg_slot;
    logic [1:0]            cw_index;
    logic [LPN_W-1:0]      lpn;
    logic [PPA_W-1:0]      ppa;
    logic                  parity;
    logic                  raw_only;
    logic                  peer;
  } anf_cw_desc_t;

  typedef struct packed {
    logic [PHY_W-1:0] data;
    logic             last;
  } anf_raw_beat_t;

  typedef enum logic [1:0] {
    DEC_OK   = 2'd0,
    DEC_FAIL = 2'd1,
    DEC_CRC  = 2'd2,
    DEC_TAG  = 2'd3
  } anf_dec_status_e;

  // Decoder port of staging: one whole 1,024-bit row per beat, 8 rows per
  // codeword, row 0 first. Level 1 and recovery share it a codeword at a time.
  localparam int unsigned STG_ROW_W = 1024;
  localparam int unsigned STG_ROWS_PER_CW = USER_BYTES * 8 / STG_ROW_W;

  typedef struct packed {
    logic [STG_SLOT_W-1:0] stg_slot;
    logic [1:0]            cw_index;
    logic [2:0]            row;
    logic [STG_ROW_W-1:0]  data;
  } anf_stg_wr_t;

  // Level-1 failure to recovery: one header, then the raw codeword as 9 rows
  // of 1,024 bits in codeword bit order (bit 0 of row 0 is codeword bit 0).
  // Recovery takes both streams at full rate whether or not it keeps the bits.
  localparam int unsigned RAW_ROW_W = 1024;
  localparam int unsigned RAW_ROWS = CW_BITS / RAW_ROW_W;

  typedef struct packed {
    anf_cw_desc_t        desc;
    anf_dec_status_e     status;
    logic [ERRCNT_W-1:0] errors;
    logic [4:0]          iterations;
  } anf_l1_fail_t;

  typedef struct packed {
    logic [RAW_ROW_W-1:0] data;
    logic                 last;
  } anf_raw_row_t;

  // Recovery read of one codeword, queued with the host reads of its die.
  // offset_valid asks for read-offset step offset on the page's level.
  localparam int unsigned RECOV_W = 3;

  typedef struct packed {
    anf_cw_desc_t desc;
    logic         offset_valid;
    logic [3:0]   offset;
  } anf_recov_read_t;

  // Recovery to min-sum decoder: 36 beats of 256 codeword positions, position
  // 256 * beat + i in bit i. level3 selects the strobe bits and the soft LLR
  // table, else the hard table is used.
  localparam int unsigned MS_BEAT_W = 256;
  localparam int unsigned MS_IN_BEATS = CW_BITS / MS_BEAT_W;
  localparam int unsigned MS_OUT_BEATS = (INFO_BITS + MS_BEAT_W - 1) / MS_BEAT_W;
  localparam int unsigned MS_MAX_ITER = 20;
  localparam int unsigned LLR_W = 6;
  localparam int unsigned LLR_ENTRIES = 10;

  typedef struct packed {
    logic                 level3;
    logic [MS_BEAT_W-1:0] hard;
    logic [MS_BEAT_W-1:0] strobe_low;
    logic [MS_BEAT_W-1:0] strobe_high;
    logic                 last;
  } anf_ms_in_t;

  // Decisions on the 8,320 information positions in 33 beats, the last
  // holding 128. The summary fields are valid on the last beat.
  typedef struct packed {
    logic [MS_BEAT_W-1:0] data;
    logic                 last;
    logic                 converged;
    logic [4:0]           iterations;
    logic [ERRCNT_W-1:0]  errors;
  } anf_ms_out_t;

  typedef struct packed {
    anf_cw_desc_t        desc;
    anf_dec_status_e     status;
    logic [ERRCNT_W-1:0] errors;
    logic [4:0]          iterations;
    anf_tag_t            tag;
  } anf_cw_result_t;

  // Staging slot classes
  typedef enum logic [1:0] {
    SC_HOST_READ  = 2'd0,
    SC_HOST_WRITE = 2'd1,
    SC_GC         = 2'd2,
    SC_RECOV      = 2'd3
  } anf_stg_class_e;

  // The tag names the requester and comes back with the grant and its class
  localparam int unsigned STG_TAG_W = DIE_W;

  typedef struct packed {
    anf_stg_class_e       sclass;
    logic [OWNER_W-1:0]   owner;
    logic [STG_TAG_W-1:0] tag;
  } anf_stg_alloc_req_t;

  typedef struct packed {
    logic [STG_SLOT_W-1:0] stg_slot;
    anf_stg_class_e        sclass;
    logic [STG_TAG_W-1:0]  tag;
  } anf_stg_alloc_rsp_t;

  // Front-end buffer address of a command slot, sent at acceptance
  typedef struct packed {
    logic [CMD_SLOT_W-1:0] slot;
    logic [ADDR_W-13:0]    page_addr;
  } anf_stg_bind_t;

  typedef struct packed {logic [CMD_SLOT_W-1:0] slot;} anf_zero_req_t;

  typedef struct packed {
    logic [CMD_SLOT_W-1:0] slot;
    anf_status_e           status;
  } anf_read_done_t;

  typedef struct packed {logic [CMD_SLOT_W-1:0] slot;} anf_fetch_err_t;

  // Encoder reads staged user data, a codeword at a time
  typedef struct packed {
    logic [STG_SLOT_W-1:0] stg_slot;
    logic [1:0]            cw_index;
    logic                  release_slot;
  } anf_stg_rd_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
  } anf_stg_rd_beat_t;

  // ---------------------------------------------------------------------------
  // Die scheduler to channel sequencer
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    CH_RESET    = 4'd0,
    CH_STATUS   = 4'd1,
    CH_READ     = 4'd2,
    CH_DATA_OUT = 4'd3,
    CH_PROG_CW  = 4'd4,
    CH_ERASE    = 4'd5,
    CH_SUSPEND  = 4'd6,
    CH_RESUME   = 4'd7,
    CH_SET_FEAT = 4'd8,
    CH_GET_FEAT = 4'd9,
    CH_PROG_DROP = 4'd10
  } anf_chan_op_e;

  // CH_READ: multi_plane reads both planes of ppa.page. cache asks for a
  // sequential cache read of the next page. CH_DATA_OUT moves one slot with its
  // descriptor. CH_PROG_CW sends one codeword of the job on the die, cw_index
  // 0-95 in data-in order, with command and address before the first codeword
  // of a page and the confirm after its last.
  // CH_PROG_DROP takes one codeword from the encoder without a bus word, for
  // the codewords of a job whose die timed out in data in.
  typedef struct packed {
    anf_chan_op_e     op;
    logic [CE_W-1:0]  ce;
    logic [PPA_W-1:0] ppa;
    logic             multi_plane;
    logic             cache;
    logic             suspend_erase;
    logic [6:0]       cw_index;
    logic [7:0]       feat_addr;
    logic [31:0]      feat_data;
    anf_cw_desc_t     desc;
  } anf_chan_cmd_t;

  typedef struct packed {
    anf_chan_op_e    op;
    logic [CE_W-1:0] ce;
    logic [7:0]      status;
    logic [31:0]     feat_data;
  } anf_chan_done_t;

endpackage
/* verilator lint_on UNUSEDPARAM */
