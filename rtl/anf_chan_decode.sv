// Channel command decode

module anf_chan_decode
  import anf_pkg::*;
  import anf_chan_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic tbl_wr_valid,
    // Table entries are bytes in data bits 7:0
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_tbl_wr_t tbl_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cmd_valid,
    output logic cmd_ready,
    input anf_chan_cmd_t cmd,
    input logic [CFG.ces-1:0] transfer_ces,
    output logic suspend_valid,
    input logic suspend_ready,
    output anf_chan_plan_t suspend_plan,
    output logic suspend_count,
    input logic [CFG.ces-1:0] busy_ces,
    output logic short_valid,
    input logic short_ready,
    output anf_chan_plan_t short_plan,
    output logic [LANE_COUNT_W-1:0] short_count,
    output logic long_valid,
    input logic long_ready,
    output anf_chan_plan_t long_plan,
    output logic [LANE_COUNT_W-1:0] long_count,
    output anf_chan_feat_table_t feat_table
);

  localparam int unsigned CE_INDEX_W = (CFG.ces <= 1) ? 1 : $clog2(CFG.ces);
  localparam logic [1:0] LEVEL_UPPER = 2'(LEVELS - 1);

  // Entries below CT_OFFSET_DEFAULT hold opcodes and feature addresses
  localparam int unsigned OP_ENTRIES = CT_OFFSET_DEFAULT;
  localparam int unsigned OP_INDEX_W = $clog2(OP_ENTRIES);

  // Firmware table and per-die offset state
  logic [OP_ENTRIES-1:0][7:0] op_table;
  logic [7:0] default_level;
  logic [LEVELS-1:0][OFFSET_STEPS-1:0][7:0] offset_table;
  logic [5:0] offset_entry;
  logic [CFG.ces-1:0][LEVELS-1:0] offset_on;
  logic [CFG.ces-1:0][LEVELS-1:0][OFFSET_STEP_W-1:0] offset_step;

  // The die field is implied by the channel and chip enable
  /* verilator lint_off UNUSEDSIGNAL */
  anf_ppa_t ppa;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CE_INDEX_W-1:0] ce_index;
  logic [1:0] read_level;
  logic [1:0] prog_level;
  logic prog_plane;
  logic page_start;
  logic page_end;
  logic [PAGE_W-1:0] prog_page;
  logic offset_request;
  logic [OFFSET_STEP_W-1:0] request_step;
  logic [COLUMN_W-1:0] slot_column;
  logic [COLUMN_W-1:0] cw_column;
  logic single_cw;
  logic load;
  logic offset_write;
  logic [LEVELS-1:0] next_offset_on;
  logic [LEVELS-1:0][OFFSET_STEP_W-1:0] next_offset_step;
  anf_chan_plan_t next_plan;
  logic is_long;
  logic is_suspend;
  logic suspend_room;
  logic short_room;
  logic long_room;

  // Offset entries are grouped by level, sixteen steps each
  assign offset_entry = 6'(tbl_wr.index - 16'(CT_OFFSET_VALUES));
  assign load         = cmd_valid && cmd_ready;
  assign is_long      = is_transfer(cmd.op);
  assign is_suspend   = cmd.op == CH_SUSPEND;

  // A short command waits while its own die has a transfer in the unit, and a
  // suspend while its die has any command in it, so the commands of one die
  // stay in order
  assign cmd_ready = is_long ? long_room : is_suspend ? suspend_room && !busy_ces[ce_index] :
      short_room && !transfer_ces[ce_index];

  // Load table entries
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_table      <= '0;
      default_level <= '0;
      offset_table  <= '0;
    end else if (tbl_wr_valid && tbl_wr.table_id == TBL_CHAN_OP) begin
      if (tbl_wr.index < 16'(OP_ENTRIES)) begin
        op_table[tbl_wr.index[OP_INDEX_W-1:0]] <= tbl_wr.data[7:0];
      end
      if (tbl_wr.index == 16'(CT_OFFSET_DEFAULT)) begin
        default_level <= tbl_wr.data[7:0];
      end
      if (tbl_wr.index >= 16'(CT_OFFSET_VALUES)
          && tbl_wr.index < 16'(CT_OFFSET_VALUES + LEVELS * OFFSET_STEPS)) begin
        offset_table[offset_entry[5:4]][offset_entry[3:0]] <= tbl_wr.data[7:0];
      end
    end
  end

  // Share the read-offset entries with the sequencer
  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      feat_table.feat_addr[level] = op_table[CT_FEAT_OFFSET_LOWER+level];
    end
    feat_table.default_level = default_level;
    feat_table.offset_values = offset_table;
  end

  // Split address fields
  always_comb begin
    ppa            = anf_ppa_t'(cmd.ppa);
    ce_index       = cmd.ce[CE_INDEX_W-1:0];
    read_level     = page_level(ppa.page);
    prog_level     = cmd.cw_index[6:5];
    prog_plane     = cmd.cw_index[4];
    page_start     = cmd.cw_index[3:0] == '0;
    page_end       = cmd.cw_index[3:0] == 4'(CW_PER_PAGE - 1);
    prog_page      = ppa.page + PAGE_W'(prog_level);
    offset_request = cmd.feat_addr[OFFSET_ENABLE_BIT];
    request_step   = cmd.feat_addr[OFFSET_STEP_W-1:0];
    slot_column    = COLUMN_W'(SLOT_BYTES) * COLUMN_W'(ppa.slot);
    cw_column      = COLUMN_W'(CW_BYTES) * COLUMN_W'(cmd.desc.cw_index);
    single_cw      = cmd.desc.rclass == RC_RECOV;
  end

  // Plan SET FEATURES ahead of reads
  always_comb begin
    next_offset_on   = offset_on[ce_index];
    next_offset_step = offset_step[ce_index];
    offset_write     = 1'b0;
    next_plan        = '0;
    if (cmd.op == CH_READ && !cmd.cache) begin
      offset_write          = 1'b1;
      next_plan.offset_en   = offset_request;
      next_plan.offset_step = request_step;
      for (int level = 0; level < LEVELS; level++) begin
        if (!offset_request) begin
          next_plan.feat_mask[level] = offset_on[ce_index][level];
          next_offset_on[level]      = 1'b0;
          next_offset_step[level]    = '0;
        end else if (read_level == 2'(level)) begin
          next_plan.feat_mask[level] = !offset_on[ce_index][level]
              || offset_step[ce_index][level] != request_step;
          next_offset_on[level] = 1'b1;
          next_offset_step[level] = request_step;
        end
      end
    end
    if (cmd.op == CH_RESET) begin
      offset_write     = 1'b1;
      next_offset_on   = '0;
      next_offset_step = '0;
    end

    // Fields common to every op
    next_plan.op          = cmd.op;
    next_plan.ce          = cmd.ce;
    next_plan.opcode_en   = 1'b1;
    next_plan.row         = {ppa.block, ppa.plane, ppa.page};
    next_plan.feat_byte   = cmd.feat_addr;
    next_plan.din_word    = cmd.feat_data;
    next_plan.desc        = cmd.desc;
    next_plan.multi_plane = cmd.multi_plane;
    next_plan.confirm[0]  = OPC_READ_START;
    next_plan.confirm[1]  = OPC_READ_START;

    // Choose command bytes
    case (cmd.op)
      CH_RESET: begin
        next_plan.opcode  = OPC_RESET;
        next_plan.end_gap = GAP_WB;
      end
      CH_STATUS: begin
        next_plan.opcode    = cmd.multi_plane ? OPC_STATUS_ENH : OPC_STATUS;
        next_plan.addr_mode = cmd.multi_plane ? ADDR_ROW : ADDR_NONE;
        next_plan.multi_plane = 1'b0;
        next_plan.data_mode = DATA_CAPTURE;
        next_plan.data_gap  = GAP_WHR;
        next_plan.end_gap   = GAP_RHW;
      end
      CH_READ: begin
        next_plan.end_gap = GAP_WB;
        if (cmd.cache) begin
          next_plan.opcode = cmd.cw_index[0] ? OPC_CACHE_LAST : OPC_CACHE_NEXT;
          next_plan.multi_plane = 1'b0;
        end else begin
          next_plan.prefix     = op_table[OP_INDEX_W'(CT_PREFIX_LOWER)+OP_INDEX_W'(read_level)];
          next_plan.prefix_en  = next_plan.prefix != OPC_READ;
          next_plan.opcode     = OPC_READ;
          next_plan.addr_mode  = ADDR_FULL;
          next_plan.confirm_en = 1'b1;
          next_plan.confirm[0] = cmd.multi_plane ? OPC_READ_MULTI : OPC_READ_START;
          if (cmd.multi_plane) begin
            next_plan.row[ROW_PLANE_BIT] = 1'b0;
          end
        end
      end
      CH_DATA_OUT: begin
        next_plan.opcode      = OPC_COLUMN;
        next_plan.addr_mode   = ADDR_FULL;
        next_plan.column      = single_cw ? slot_column + cw_column : slot_column;
        next_plan.single_cw   = single_cw;
        next_plan.multi_plane = 1'b0;
        next_plan.confirm_en  = 1'b1;
        next_plan.confirm[0]  = OPC_COLUMN_END;
        next_plan.data_mode   = DATA_RAW;
        next_plan.data_gap    = GAP_CCS;
        next_plan.end_gap     = GAP_RHW;
      end
      CH_PROG_CW: begin
        next_plan.prefix = op_table[OP_INDEX_W'(CT_PREFIX_LOWER)+OP_INDEX_W'(prog_level)];
        next_plan.prefix_en = page_start && next_plan.prefix != OPC_READ;
        next_plan.opcode_en = page_start;
        next_plan.opcode = OPC_PROG;
        next_plan.addr_mode = page_start ? ADDR_FULL : ADDR_NONE;
        next_plan.row = {ppa.block, prog_plane, prog_page};
        next_plan.multi_plane = 1'b0;
        next_plan.confirm_en = page_end;
        next_plan.confirm_after_data = 1'b1;
        if (!prog_plane) begin
          next_plan.confirm[0] = OPC_PROG_MULTI;
        end else if (prog_level == LEVEL_UPPER) begin
          next_plan.confirm[0] = OPC_PROG_START;
        end else begin
          next_plan.confirm[0] = op_table[CT_PROG_LEVEL_CONFIRM];
        end
        next_plan.data_mode = DATA_PROG;
        next_plan.data_gap  = page_start ? GAP_ADL : GAP_NONE;
        next_plan.end_gap   = page_end ? GAP_WB : GAP_NONE;
      end
      // Take the codeword off the encoder stream and leave the bus alone
      CH_PROG_DROP: begin
        next_plan.opcode_en   = 1'b0;
        next_plan.multi_plane = 1'b0;
        next_plan.data_mode   = DATA_DROP;
      end
      CH_ERASE: begin
        next_plan.opcode     = OPC_ERASE;
        next_plan.addr_mode  = ADDR_ROW;
        next_plan.row        = {ppa.block, cmd.multi_plane ? 1'b0 : ppa.plane, PAGE_W'(0)};
        next_plan.confirm_en = 1'b1;
        next_plan.confirm[0] = cmd.multi_plane ? OPC_ERASE_MULTI : OPC_ERASE_START;
        next_plan.confirm[1] = OPC_ERASE_START;
        next_plan.end_gap    = GAP_WB;
      end
      CH_SUSPEND: begin
        next_plan.opcode = cmd.suspend_erase ? op_table[CT_ERASE_SUSPEND]
            : op_table[CT_PROG_SUSPEND];
        next_plan.multi_plane = 1'b0;
        next_plan.end_gap = GAP_WB;
      end
      CH_RESUME: begin
        next_plan.opcode = cmd.suspend_erase ? op_table[CT_ERASE_RESUME] : op_table[CT_PROG_RESUME];
        next_plan.multi_plane = 1'b0;
        next_plan.end_gap = GAP_WB;
      end
      CH_SET_FEAT: begin
        next_plan.opcode      = OPC_SET_FEAT;
        next_plan.addr_mode   = ADDR_FEAT;
        next_plan.multi_plane = 1'b0;
        next_plan.data_mode   = DATA_FEAT;
        next_plan.data_gap    = GAP_ADL;
        next_plan.end_gap     = GAP_FEAT;
      end
      CH_GET_FEAT: begin
        next_plan.opcode      = OPC_GET_FEAT;
        next_plan.addr_mode   = ADDR_FEAT;
        next_plan.multi_plane = 1'b0;
        next_plan.data_mode   = DATA_CAPTURE;
        next_plan.data_gap    = GAP_GET_FEAT;
        next_plan.end_gap     = GAP_RHW;
      end
      default: begin
        next_plan.opcode_en   = 1'b0;
        next_plan.multi_plane = 1'b0;
      end
    endcase
  end

  // Queue suspends, other short commands and transfers apart
  anf_fifo #(
      .T(anf_chan_plan_t),
      .DEPTH(1)
  ) u_suspend_lane (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmd_valid && is_suspend && !busy_ces[ce_index]),
      .in_ready(suspend_room),
      .in_data(next_plan),
      .out_valid(suspend_valid),
      .out_ready(suspend_ready),
      .out_data(suspend_plan),
      .count(suspend_count)
  );

  anf_fifo #(
      .T(anf_chan_plan_t),
      .DEPTH(LANE_DEPTH)
  ) u_short_lane (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmd_valid && !is_long && !is_suspend && !transfer_ces[ce_index]),
      .in_ready(short_room),
      .in_data(next_plan),
      .out_valid(short_valid),
      .out_ready(short_ready),
      .out_data(short_plan),
      .count(short_count)
  );

  anf_fifo #(
      .T(anf_chan_plan_t),
      .DEPTH(LANE_DEPTH)
  ) u_long_lane (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmd_valid && is_long),
      .in_ready(long_room),
      .in_data(next_plan),
      .out_valid(long_valid),
      .out_ready(long_ready),
      .out_data(long_plan),
      .count(long_count)
  );

  // Track offsets set in each die
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_on   <= '0;
      offset_step <= '0;
    end else if (load && offset_write) begin
      offset_on[ce_index]   <= next_offset_on;
      offset_step[ce_index] <= next_offset_step;
    end
  end

`ifndef SYNTHESIS
  ce_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> 32'(cmd.ce) < CFG.ces);
  prog_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd.op == CH_PROG_CW |-> 32'(cmd.cw_index) < CW_PER_DIE_WL);
  suspend_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      suspend_valid && !suspend_ready |=> suspend_valid && $stable(
      suspend_plan
  ));
  short_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      short_valid && !short_ready |=> short_valid && $stable(
      short_plan
  ));
  long_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      long_valid && !long_ready |=> long_valid && $stable(
      long_plan
  ));
`endif

endmodule
