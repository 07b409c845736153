// Channel sequencer types

package anf_chan_pkg;

  import anf_pkg::*;

  // Sizes. The receive buffer covers the DOUT to raw round trip (about 12
  // cycles), so data out runs at one word per cycle.
  localparam int unsigned RX_DEPTH = 16;
  localparam int unsigned RX_COUNT_W = $clog2(RX_DEPTH + 1);
  localparam int unsigned GAP_W = 12;
  localparam int unsigned BEAT_W = $clog2(BEATS_PER_CW);
  localparam int unsigned FRAME_W = $clog2(FRAME_CYCLES);
  localparam int unsigned ROW_W = BLOCK_W + 1 + PAGE_W;
  localparam int unsigned ROW_PLANE_BIT = PAGE_W;
  localparam int unsigned COLUMN_W = 16;
  localparam int unsigned OFFSET_STEP_W = 4;
  localparam int unsigned OFFSET_STEPS = 1 << OFFSET_STEP_W;
  localparam int unsigned FEAT_UNIT_SHIFT = 3;
  localparam int unsigned CW_BYTES = CW_BITS / 8;
  localparam int unsigned SLOT_BYTES = CW_PER_SLOT * CW_BYTES;

  // Each lane holds the commands that anf_dsched may have in flight of its kind
  localparam int unsigned LANE_DEPTH = 2;
  localparam int unsigned LANE_COUNT_W = $clog2(LANE_DEPTH + 1);

  // ONFI opcodes
  localparam logic [7:0] OPC_READ = 8'h00;
  localparam logic [7:0] OPC_READ_MULTI = 8'h32;
  localparam logic [7:0] OPC_READ_START = 8'h30;
  localparam logic [7:0] OPC_CACHE_NEXT = 8'h31;
  localparam logic [7:0] OPC_CACHE_LAST = 8'h3F;
  localparam logic [7:0] OPC_COLUMN = 8'h06;
  localparam logic [7:0] OPC_COLUMN_END = 8'hE0;
  localparam logic [7:0] OPC_PROG = 8'h80;
  localparam logic [7:0] OPC_PROG_MULTI = 8'h11;
  localparam logic [7:0] OPC_PROG_START = 8'h10;
  localparam logic [7:0] OPC_ERASE = 8'h60;
  localparam logic [7:0] OPC_ERASE_MULTI = 8'hD1;
  localparam logic [7:0] OPC_ERASE_START = 8'hD0;
  localparam logic [7:0] OPC_STATUS = 8'h70;
  localparam logic [7:0] OPC_STATUS_ENH = 8'h78;
  localparam logic [7:0] OPC_SET_FEAT = 8'hEF;
  localparam logic [7:0] OPC_GET_FEAT = 8'hEE;
  localparam logic [7:0] OPC_RESET = 8'hFF;

  // Read offset request in chan_cmd.feat_addr of a CH_READ
  localparam int unsigned OFFSET_ENABLE_BIT = 7;

  typedef enum logic [1:0] {
    ADDR_NONE = 2'd0,
    ADDR_FULL = 2'd1,
    ADDR_ROW  = 2'd2,
    ADDR_FEAT = 2'd3
  } anf_chan_addr_e;

  typedef enum logic [2:0] {
    DATA_NONE    = 3'd0,
    DATA_PROG    = 3'd1,
    DATA_FEAT    = 3'd2,
    DATA_RAW     = 3'd3,
    DATA_CAPTURE = 3'd4,
    DATA_DROP    = 3'd5
  } anf_chan_data_e;

  typedef enum logic [3:0] {
    GAP_NONE     = 4'd0,
    GAP_WB       = 4'd1,
    GAP_WHR      = 4'd2,
    GAP_ADL      = 4'd3,
    GAP_CCS      = 4'd4,
    GAP_RHW      = 4'd5,
    GAP_FEAT     = 4'd6,
    GAP_GET_FEAT = 4'd7,
    GAP_DBSY     = 4'd8
  } anf_chan_gap_e;

  localparam int unsigned GAP_KINDS = 9;

  // Data outs and program codewords queue apart from the short commands
  function automatic logic is_transfer(anf_chan_op_e op);
    return op == CH_DATA_OUT || op == CH_PROG_CW || op == CH_PROG_DROP;
  endfunction

  // Read-offset entries of the firmware table
  typedef struct packed {
    logic [LEVELS-1:0][7:0]                   feat_addr;
    logic [7:0]                               default_level;
    logic [LEVELS-1:0][OFFSET_STEPS-1:0][7:0] offset_values;
  } anf_chan_feat_table_t;

  // Decoded command, as the sequencer walks it
  typedef struct packed {
    anf_chan_op_e             op;
    logic [CE_W-1:0]          ce;
    logic [LEVELS-1:0]        feat_mask;
    logic                     offset_en;
    logic [OFFSET_STEP_W-1:0] offset_step;
    logic                     prefix_en;
    logic [7:0]               prefix;
    logic                     opcode_en;
    logic [7:0]               opcode;
    anf_chan_addr_e           addr_mode;
    logic [COLUMN_W-1:0]      column;
    logic [ROW_W-1:0]         row;
    logic [7:0]               feat_byte;
    logic                     multi_plane;
    logic                     single_cw;
    logic                     confirm_en;
    logic                     confirm_after_data;
    logic [1:0][7:0]          confirm;
    anf_chan_data_e           data_mode;
    anf_chan_gap_e            data_gap;
    anf_chan_gap_e            end_gap;
    logic [PHY_W-1:0]         din_word;
    anf_cw_desc_t             desc;
  } anf_chan_plan_t;

endpackage
