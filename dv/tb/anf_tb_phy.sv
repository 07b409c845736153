// Testbench PHY and die-bus front of one channel

module anf_tb_phy
  import anf_pkg::*;
#(
    parameter int unsigned CES = 4,
    parameter int unsigned PLANES = 2,
    parameter int unsigned RX_LATENCY = 4
) (
    input  logic                    clk,
    input  logic                    tb_rst_n,
    input  logic                    dut_rst_n,
    input  logic        [     63:0] cycle,
    input  logic                    phy_tx_valid,
    input  anf_phy_tx_t             phy_tx,
    input  logic                    axi_write_held,
    output logic                    phy_rx_valid,
    output logic        [PHY_W-1:0] phy_rx_data,
    output logic        [      7:0] phy_rb_n
);

  localparam int unsigned PAGE_BITS = PAGE_BYTES * 8;
  localparam int unsigned PAGE_WORDS = PAGE_BYTES / 4;
  localparam int unsigned WORD_COUNT_W = $clog2(PAGE_WORDS + 1);
  localparam int unsigned COLUMN_W = 16;
  localparam int unsigned MAX_CMDS = 8;
  localparam int unsigned MAX_ADDRS = 16;
  localparam int unsigned CMD_COUNT_W = $clog2(MAX_CMDS + 1);
  localparam int unsigned ADDR_COUNT_W = $clog2(MAX_ADDRS + 1);
  localparam int unsigned CE_INDEX_W = (CES <= 1) ? 1 : $clog2(CES);
  localparam int unsigned FLAG_W = 16;
  localparam int unsigned BUSY_W = 32;
  localparam int unsigned METER_CAUSES = 9;
  localparam int unsigned METER_W = METER_CAUSES * 32;

  // Violation and event flags, reported with each operation
  localparam int unsigned F_T_ADL = 0;
  localparam int unsigned F_T_WHR = 1;
  localparam int unsigned F_T_RHW = 2;
  localparam int unsigned F_T_RR = 3;
  localparam int unsigned F_T_FEAT = 4;
  localparam int unsigned F_T_CCS = 5;
  localparam int unsigned F_BUSY_ACCESS = 6;
  localparam int unsigned F_DOUT_NO_MODE = 7;
  localparam int unsigned F_OVERFLOW = 8;
  localparam int unsigned F_TX_IN_RESET = 9;
  localparam int unsigned F_CLOSED_BY_DOUT = 10;
  localparam int unsigned F_DOUT_PAST_PAGE = 11;
  localparam int unsigned F_NO_OPEN_OP = 12;
  localparam int unsigned F_CE_RANGE = 13;
  localparam int unsigned F_T_WB = 14;
  localparam int unsigned F_T_DBSY = 15;
  localparam logic [FLAG_W-1:0] NOT_VIOLATIONS = FLAG_W'(1) << F_CLOSED_BY_DOUT;

  // Standard ONFI opcodes that the bus front decodes itself
  localparam logic [7:0] OP_READ_MODE = 8'h00;
  localparam logic [7:0] OP_READ_END = 8'h30;
  localparam logic [7:0] OP_CACHE_SEQ = 8'h31;
  localparam logic [7:0] OP_CACHE_END = 8'h3F;
  localparam logic [7:0] OP_READ_MULTI = 8'h32;
  localparam logic [7:0] OP_COLUMN_END = 8'hE0;
  localparam logic [7:0] OP_PROG_END = 8'h10;
  localparam logic [7:0] OP_PROG_MULTI = 8'h11;
  localparam logic [7:0] OP_PROG_CACHE = 8'h15;
  localparam logic [7:0] OP_ERASE_END = 8'hD0;
  localparam logic [7:0] OP_ERASE_MULTI = 8'hD1;
  localparam logic [7:0] OP_STATUS = 8'h70;
  localparam logic [7:0] OP_STATUS_ENH = 8'h78;
  localparam logic [7:0] OP_RESET = 8'hFF;
  localparam logic [7:0] OP_RESET_SYNC = 8'hFC;
  localparam logic [7:0] OP_RESET_LUN = 8'hFA;
  localparam logic [7:0] OP_SET_FEAT = 8'hEF;
  localparam logic [7:0] OP_GET_FEAT = 8'hEE;
  localparam logic [7:0] OP_READ_ID = 8'h90;
  localparam logic [7:0] OP_PARAM_PAGE = 8'hEC;
  localparam int unsigned STATUS_ENH_ADDRS = 3;
  localparam logic [23:0] STATUS_FILL = 24'hA55AC3;

  typedef enum logic [1:0] {
    MODE_NONE,
    MODE_STATUS,
    MODE_FEATURE,
    MODE_PAGE
  } out_mode_e;

  // Settings, controls and loads below are written by Python through VPI
  /* verilator lint_off UNDRIVEN */
  logic          [           255:0] cfg_vendor_mask;
  logic          [             7:0] cfg_t_wb;
  logic          [             7:0] cfg_t_adl;
  logic          [             7:0] cfg_t_whr;
  logic          [             7:0] cfg_t_ccs;
  logic          [             7:0] cfg_t_rhw;
  logic          [             7:0] cfg_t_rr;
  logic          [             7:0] cfg_t_feat;
  logic                             cfg_check_ccs;
  logic          [             4:0] cfg_plane_bit;

  // Bus time meter settings
  logic                             cfg_meter_enable;
  logic          [            31:0] cfg_meter_window;
  logic          [             7:0] cfg_suspend_program;
  logic          [             7:0] cfg_suspend_erase;

  // Busy and status control from Python
  logic          [            31:0] ctl_seq;
  logic          [  CE_INDEX_W-1:0] ctl_ce;
  logic                             ctl_busy_valid;
  logic          [      BUSY_W-1:0] ctl_busy_cycles;
  logic                             ctl_status_valid;
  logic          [             7:0] ctl_status;

  // Page register loads from Python
  logic          [            31:0] load_seq;
  logic          [  CE_INDEX_W-1:0] load_ce;
  logic                             load_plane;
  logic          [   PAGE_BITS-1:0] load_data;

  /* verilator lint_on UNDRIVEN */

  // Closed operation handed to Python, read through VPI
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [            31:0] txn_seq;
  logic                             txn_status_op;
  logic          [  CE_INDEX_W-1:0] txn_ce;
  logic          [  MAX_CMDS*8-1:0] txn_cmds;
  logic          [ CMD_COUNT_W-1:0] txn_cmd_count;
  logic          [ CMD_COUNT_W-1:0] txn_addr_after;
  logic          [ MAX_ADDRS*8-1:0] txn_addrs;
  logic          [ADDR_COUNT_W-1:0] txn_addr_count;
  logic          [WORD_COUNT_W-1:0] txn_din_words;
  logic          [   PAGE_BITS-1:0] txn_din;
  logic          [            31:0] txn_dout_words;
  logic          [            63:0] txn_start;
  logic          [            63:0] txn_end;
  logic          [      FLAG_W-1:0] txn_flags;

  // Codeword data outs: one report per 288 page DOUT words of a die
  logic          [            31:0] cw_seq;
  logic          [  CE_INDEX_W-1:0] cw_ce;
  logic          [            63:0] cw_start;
  logic          [            63:0] cw_end;
  logic          [            15:0] cw_between;

  // Violation summary
  logic          [            31:0] viol_count;
  logic          [      FLAG_W-1:0] viol_mask;

  // Bus time by cause
  logic          [            31:0] meter_window_seq;
  logic          [     METER_W-1:0] meter_window_totals;
  logic          [     METER_W-1:0] meter_totals;
  logic          [     METER_W-1:0] meter_last_totals;
  logic          [            63:0] meter_first_cycle;
  logic          [            63:0] meter_last_cycle;
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-die assembly state
  logic                             op_open               [       CES];
  logic          [  MAX_CMDS*8-1:0] op_cmds               [       CES];
  logic          [ CMD_COUNT_W-1:0] op_cmd_count          [       CES];
  logic          [ CMD_COUNT_W-1:0] op_addr_after         [       CES];
  logic          [ MAX_ADDRS*8-1:0] op_addrs              [       CES];
  logic          [ADDR_COUNT_W-1:0] op_addr_count         [       CES];
  logic          [WORD_COUNT_W-1:0] op_din_words          [       CES];
  logic          [   PAGE_BITS-1:0] op_din                [       CES];
  logic          [            63:0] op_start              [       CES];
  logic          [      FLAG_W-1:0] op_flags              [       CES];
  logic          [            31:0] dout_words            [       CES];
  logic                             status_addr_wait      [       CES];
  logic          [             1:0] status_addr_left      [       CES];

  // Per-die output and timing state
  out_mode_e                        mode                  [       CES];
  logic          [    COLUMN_W-1:0] column                [       CES];
  logic                             plane_sel             [       CES];
  logic          [             7:0] feat_sel              [       CES];
  logic          [            31:0] feature               [       CES] [   256];
  logic          [   PAGE_BITS-1:0] page_reg              [       CES] [PLANES];
  logic          [      BUSY_W-1:0] busy_count            [       CES];
  logic                             busy_hold             [       CES];
  logic          [             7:0] status_reg            [       CES];
  logic          [            63:0] last_word             [       CES];
  anf_phy_kind_e                    last_kind             [       CES];
  logic          [             7:0] last_cmd              [       CES];
  logic          [            63:0] ready_at              [       CES];
  logic                             ready_seen            [       CES];
  logic          [             8:0] cw_words              [       CES];
  logic          [            63:0] cw_first              [       CES];
  logic          [            15:0] cw_gap_words          [       CES];
  logic          [            15:0] words_since_cw;
  logic          [            63:0] channel_quiet_until;
  logic          [            63:0] channel_feature_until;
  logic          [            63:0] quiet_until           [       CES];
  logic          [            63:0] feature_ready_at      [       CES];
  logic          [            63:0] last_dout;
  logic          [  CE_INDEX_W-1:0] last_dout_ce;
  logic                             dout_seen;
  logic                             whr_pending           [       CES];
  logic                             page_dout_seen        [       CES];
  logic          [            31:0] ctl_seen;
  logic          [            31:0] load_seen;
  logic                             meter_load_now;
  logic          [  CE_INDEX_W-1:0] meter_load_ce;
  logic                             meter_load_plane;

  // Read-out pipeline
  logic                             rx_valid_pipe         [RX_LATENCY];
  logic          [       PHY_W-1:0] rx_data_pipe          [RX_LATENCY];

  // Decode the current word
  anf_phy_kind_e                    word_kind;
  logic          [  CE_INDEX_W-1:0] word_ce;
  logic          [             7:0] word_byte;
  logic                             word_ce_ok;
  logic                             die_busy              [       CES];

  assign word_kind = phy_tx.kind;
  assign word_ce = CE_INDEX_W'(phy_tx.ce);
  assign word_byte = phy_tx.data[7:0];
  assign word_ce_ok = 32'(phy_tx.ce) < CES;

  for (genvar ce = 0; ce < 8; ce++) begin : g_rb
    if (ce < CES) begin : g_die
      assign die_busy[ce] = busy_hold[ce] || (busy_count[ce] != '0);
      assign phy_rb_n[ce] = !die_busy[ce];
    end else begin : g_none
      assign phy_rb_n[ce] = 1'b1;
    end
  end

  // Opcode classes
  function automatic logic is_end_cmd(logic [7:0] value, logic [255:0] vendor);
    case (value)
      OP_READ_END, OP_CACHE_SEQ, OP_CACHE_END, OP_READ_MULTI, OP_COLUMN_END, OP_PROG_END,
          OP_PROG_MULTI, OP_PROG_CACHE, OP_ERASE_END, OP_ERASE_MULTI, OP_RESET, OP_RESET_SYNC,
          OP_RESET_LUN:
      return 1'b1;
      default: return vendor[value];
    endcase
  endfunction

  function automatic logic is_busy_cmd(logic [7:0] value, logic [255:0] vendor);
    case (value)
      OP_READ_END, OP_CACHE_SEQ, OP_CACHE_END, OP_READ_MULTI, OP_PROG_END, OP_PROG_MULTI,
          OP_PROG_CACHE, OP_ERASE_END, OP_ERASE_MULTI, OP_RESET, OP_RESET_SYNC, OP_RESET_LUN:
      return 1'b1;
      default: return vendor[value];
    endcase
  endfunction

  function automatic logic is_busy_ok_cmd(logic [7:0] value, logic [255:0] vendor);
    case (value)
      OP_STATUS, OP_STATUS_ENH, OP_RESET, OP_RESET_SYNC, OP_RESET_LUN: return 1'b1;
      default: return vendor[value];
    endcase
  endfunction

  function automatic logic is_page_cmd(logic [7:0] value);
    return value == OP_READ_END || value == OP_CACHE_SEQ || value == OP_CACHE_END
        || value == OP_COLUMN_END;
  endfunction

  // Address count after which an operation closes on its first command
  function automatic logic [ADDR_COUNT_W-1:0] tail_addrs(logic [7:0] value);
    case (value)
      OP_SET_FEAT, OP_GET_FEAT, OP_READ_ID, OP_PARAM_PAGE: return ADDR_COUNT_W'(1);
      default: return '0;
    endcase
  endfunction

  function automatic logic [WORD_COUNT_W-1:0] tail_words(logic [7:0] value);
    return (value == OP_SET_FEAT) ? WORD_COUNT_W'(1) : '0;
  endfunction

  function automatic logic [FLAG_W-1:0] flag(int unsigned index);
    return FLAG_W'(1) << index;
  endfunction

  // Bus front, operation assembly and die outputs. Page data (op_din, page_reg,
  // txn_din) is not reset because only the word counts say what is valid.
  always_ff @(posedge clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      txn_seq <= '0;
      txn_status_op <= 1'b0;
      txn_ce <= '0;
      txn_cmds <= '0;
      txn_cmd_count <= '0;
      txn_addr_after <= '0;
      txn_addrs <= '0;
      txn_addr_count <= '0;
      txn_din_words <= '0;
      txn_dout_words <= '0;
      txn_start <= '0;
      txn_end <= '0;
      txn_flags <= '0;
      viol_count <= '0;
      cw_seq <= '0;
      cw_ce <= '0;
      cw_start <= '0;
      cw_end <= '0;
      cw_between <= '0;
      words_since_cw <= '0;
      channel_quiet_until <= '0;
      channel_feature_until <= '0;
      viol_mask <= '0;
      last_dout <= '0;
      last_dout_ce <= '0;
      dout_seen <= 1'b0;
      ctl_seen <= '0;
      load_seen <= '0;
      meter_load_now <= 1'b0;
      meter_load_ce <= '0;
      meter_load_plane <= 1'b0;
      for (int ce = 0; ce < CES; ce++) begin
        op_open[ce] <= 1'b0;
        op_cmds[ce] <= '0;
        op_cmd_count[ce] <= '0;
        op_addr_after[ce] <= '0;
        op_addrs[ce] <= '0;
        op_addr_count[ce] <= '0;
        op_din_words[ce] <= '0;
        op_start[ce] <= '0;
        op_flags[ce] <= '0;
        dout_words[ce] <= '0;
        status_addr_wait[ce] <= 1'b0;
        status_addr_left[ce] <= '0;
        mode[ce] <= MODE_NONE;
        column[ce] <= '0;
        plane_sel[ce] <= 1'b0;
        feat_sel[ce] <= '0;
        busy_count[ce] <= '0;
        busy_hold[ce] <= 1'b0;
        status_reg[ce] <= '0;
        last_word[ce] <= '0;
        last_kind[ce] <= PHY_CMD;
        last_cmd[ce] <= '0;
        ready_at[ce] <= '0;
        ready_seen[ce] <= 1'b0;
        whr_pending[ce] <= 1'b0;
        page_dout_seen[ce] <= 1'b0;
        cw_words[ce] <= '0;
        cw_first[ce] <= '0;
        cw_gap_words[ce] <= '0;
        quiet_until[ce] <= '0;
        feature_ready_at[ce] <= '0;
        for (int index = 0; index < 256; index++) begin
          feature[ce][index] <= '0;
        end
      end
      for (int stage = 0; stage < RX_LATENCY; stage++) begin
        rx_valid_pipe[stage] <= 1'b0;
        rx_data_pipe[stage]  <= '0;
      end
    end else begin : run
      logic [    FLAG_W-1:0] word_flags;
      logic                  close_op;
      logic                  close_status;
      logic [           7:0] first_cmd;
      logic [          31:0] dout_value;
      logic                  dout_valid;
      logic [CE_INDEX_W-1:0] c;

      word_flags = '0;
      close_op = 1'b0;
      close_status = 1'b0;
      dout_valid = 1'b0;
      dout_value = '0;
      c = word_ce;

      // Count busy time down
      for (int ce = 0; ce < CES; ce++) begin
        if (busy_count[ce] != '0) begin
          busy_count[ce] <= busy_count[ce] - 1'b1;
          if (busy_count[ce] == BUSY_W'(1) && !busy_hold[ce]) begin
            ready_at[ce] <= cycle;
            ready_seen[ce] <= 1'b1;
            page_dout_seen[ce] <= 1'b0;
          end
        end
      end

      // Apply Python busy and status control
      if (ctl_seq != ctl_seen) begin
        ctl_seen <= ctl_seq;
        if (ctl_busy_valid) begin
          busy_hold[ctl_ce]  <= 1'b0;
          busy_count[ctl_ce] <= ctl_busy_cycles;
          if (ctl_busy_cycles == '0) begin
            ready_at[ctl_ce] <= cycle;
            ready_seen[ctl_ce] <= 1'b1;
            page_dout_seen[ctl_ce] <= 1'b0;
          end
        end
        if (ctl_status_valid) begin
          status_reg[ctl_ce] <= ctl_status;
        end
      end

      // Apply Python page loads
      meter_load_now <= load_seq != load_seen;
      meter_load_ce <= load_ce;
      meter_load_plane <= load_plane;
      if (load_seq != load_seen) begin
        load_seen <= load_seq;
        page_reg[load_ce][load_plane] <= load_data;
      end

      if (phy_tx_valid && !dut_rst_n) begin
        word_flags |= flag(F_TX_IN_RESET);
      end

      if (phy_tx_valid && !word_ce_ok) begin
        word_flags |= flag(F_CE_RANGE);
      end else if (phy_tx_valid) begin
        // Check the gaps that end at this word
        if (dout_seen && !(word_kind == PHY_DOUT && word_ce == last_dout_ce)
            && cycle - last_dout < 64'(cfg_t_rhw)) begin
          word_flags |= flag(F_T_RHW);
        end
        if (cycle < quiet_until[c]) begin
          word_flags |= flag(F_T_DBSY);
        end
        if (cycle < channel_quiet_until) begin
          word_flags |= flag(F_T_WB);
        end
        if (cycle < channel_feature_until) begin
          word_flags |= flag(F_T_FEAT);
        end
        if (word_kind == PHY_DOUT && mode[c] == MODE_FEATURE && cycle < feature_ready_at[c]) begin
          word_flags |= flag(F_T_FEAT);
        end
        if (word_kind == PHY_DIN && last_kind[c] == PHY_ADDR
            && cycle - last_word[c] < 64'(cfg_t_adl)) begin
          word_flags |= flag(F_T_ADL);
        end
        if (word_kind == PHY_DOUT && whr_pending[c] && cycle - last_word[c] < 64'(cfg_t_whr)) begin
          word_flags |= flag(F_T_WHR);
        end
        if (word_kind == PHY_DOUT && last_kind[c] == PHY_CMD && last_cmd[c] == OP_COLUMN_END
            && cfg_check_ccs && cycle - last_word[c] < 64'(cfg_t_ccs)) begin
          word_flags |= flag(F_T_CCS);
        end
        if (word_kind == PHY_DOUT && mode[c] == MODE_PAGE && !page_dout_seen[c] && !die_busy[c]
            && ready_seen[c] && cycle - ready_at[c] < 64'(cfg_t_rr)) begin
          word_flags |= flag(F_T_RR);
        end
        if (die_busy[c]) begin
          if (word_kind == PHY_CMD && !is_busy_ok_cmd(word_byte, cfg_vendor_mask)) begin
            word_flags |= flag(F_BUSY_ACCESS);
          end
          if (word_kind == PHY_DIN || (word_kind == PHY_DOUT && mode[c] != MODE_STATUS)) begin
            word_flags |= flag(F_BUSY_ACCESS);
          end
          if (word_kind == PHY_ADDR && !status_addr_wait[c]) begin
            word_flags |= flag(F_BUSY_ACCESS);
          end
        end

        last_word[c] <= cycle;
        last_kind[c] <= word_kind;
        if (word_kind != PHY_DOUT) begin
          words_since_cw <= words_since_cw + 1'b1;
        end

        case (word_kind)
          PHY_CMD: begin
            last_cmd[c] <= word_byte;
            whr_pending[c] <= 1'b0;
            if (word_byte == OP_STATUS) begin
              mode[c] <= MODE_STATUS;
              whr_pending[c] <= 1'b1;
              close_status = 1'b1;
            end else if (word_byte == OP_STATUS_ENH) begin
              mode[c] <= MODE_STATUS;
              status_addr_wait[c] <= 1'b1;
              status_addr_left[c] <= 2'(STATUS_ENH_ADDRS);
            end else begin
              if (word_byte == OP_READ_MODE) begin
                mode[c] <= MODE_PAGE;
              end
              if (op_open[c]) begin
                if (op_cmd_count[c] == CMD_COUNT_W'(MAX_CMDS)) begin
                  word_flags |= flag(F_OVERFLOW);
                end else begin
                  op_cmds[c][8*op_cmd_count[c]+:8] <= word_byte;
                  op_cmd_count[c] <= op_cmd_count[c] + 1'b1;
                end
              end else begin
                op_open[c] <= 1'b1;
                op_cmds[c] <= (MAX_CMDS * 8)'(word_byte);
                op_cmd_count[c] <= CMD_COUNT_W'(1);
                op_addr_after[c] <= '0;
                op_addr_count[c] <= '0;
                op_addrs[c] <= '0;
                op_din_words[c] <= '0;
                op_start[c] <= cycle;
              end
              close_op = is_end_cmd(word_byte, cfg_vendor_mask);
            end
          end

          PHY_ADDR: begin
            if (status_addr_wait[c]) begin
              status_addr_left[c] <= status_addr_left[c] - 1'b1;
              if (status_addr_left[c] == 2'd1) begin
                status_addr_wait[c] <= 1'b0;
                whr_pending[c] <= 1'b1;
                close_status = 1'b1;
              end
            end else if (!op_open[c]) begin
              word_flags |= flag(F_NO_OPEN_OP);
            end else if (op_addr_count[c] == ADDR_COUNT_W'(MAX_ADDRS)) begin
              word_flags |= flag(F_OVERFLOW);
            end else begin
              op_addrs[c][8*op_addr_count[c]+:8] <= word_byte;
              op_addr_count[c] <= op_addr_count[c] + 1'b1;
              if (op_addr_count[c] == '0) begin
                op_addr_after[c] <= op_cmd_count[c];
              end
              first_cmd = op_cmds[c][7:0];
              if (tail_addrs(
                      first_cmd
                  ) == op_addr_count[c] + 1'b1 && tail_words(
                      first_cmd
                  ) == '0) begin
                close_op = 1'b1;
              end
            end
          end

          PHY_DIN: begin
            if (!op_open[c]) begin
              word_flags |= flag(F_NO_OPEN_OP);
            end else if (op_din_words[c] == WORD_COUNT_W'(PAGE_WORDS)) begin
              word_flags |= flag(F_OVERFLOW);
            end else begin
              op_din[c][32*op_din_words[c]+:32] <= phy_tx.data;
              op_din_words[c] <= op_din_words[c] + 1'b1;
              first_cmd = op_cmds[c][7:0];
              if (tail_words(
                      first_cmd
                  ) != '0 && tail_words(
                      first_cmd
                  ) == op_din_words[c] + 1'b1) begin
                close_op = 1'b1;
              end
            end
          end

          default: begin
            last_dout <= cycle;
            last_dout_ce <= word_ce;
            dout_seen <= 1'b1;
            whr_pending[c] <= 1'b0;
            dout_words[c] <= dout_words[c] + 1'b1;
            dout_valid = 1'b1;
            if (op_open[c]) begin
              close_op = 1'b1;
              word_flags |= flag(F_CLOSED_BY_DOUT);
            end
            case (mode[c])
              MODE_STATUS: begin
                // Bits 31:8 are ignored by the block, so they carry a pattern that a lane bug would pick up
                dout_value = {
                  STATUS_FILL, status_reg[c][7], !die_busy[c], !die_busy[c], status_reg[c][4:0]
                };
              end
              MODE_FEATURE: begin
                dout_value = {STATUS_FILL, feature[c][feat_sel[c]][7:0]};
              end
              MODE_PAGE: begin
                if (32'(column[c]) + 4 > PAGE_BYTES) begin
                  word_flags |= flag(F_DOUT_PAST_PAGE);
                end else begin
                  dout_value = page_reg[c][plane_sel[c]][8*column[c]+:32];
                  page_dout_seen[c] <= 1'b1;
                  column[c] <= column[c] + COLUMN_W'(4);
                  if (cw_words[c] == '0) begin
                    cw_first[c] <= cycle;
                    cw_gap_words[c] <= words_since_cw;
                  end
                  if (cw_words[c] == 9'(BEATS_PER_CW - 1)) begin
                    cw_words[c] <= '0;
                    cw_seq <= cw_seq + 1'b1;
                    cw_ce <= c;
                    cw_start <= (cw_words[c] == '0) ? cycle : cw_first[c];
                    cw_end <= cycle;
                    cw_between <= (cw_words[c] == '0) ? words_since_cw : cw_gap_words[c];
                    words_since_cw <= '0;
                  end else begin
                    cw_words[c] <= cw_words[c] + 1'b1;
                  end
                end
              end
              default: begin
                word_flags |= flag(F_DOUT_NO_MODE);
              end
            endcase
          end
        endcase
      end

      // Read-out pipeline
      rx_valid_pipe[0] <= dout_valid;
      rx_data_pipe[0]  <= dout_value;
      for (int stage = 1; stage < RX_LATENCY; stage++) begin
        rx_valid_pipe[stage] <= rx_valid_pipe[stage-1];
        rx_data_pipe[stage]  <= rx_data_pipe[stage-1];
      end

      // Keep violations of words outside any operation
      if ((word_flags & ~NOT_VIOLATIONS) != '0) begin
        viol_count <= viol_count + 1'b1;
        viol_mask  <= viol_mask | (word_flags & ~NOT_VIOLATIONS);
      end

      // Hand over a status operation
      if (phy_tx_valid && word_ce_ok && close_status) begin
        txn_seq <= txn_seq + 1'b1;
        txn_status_op <= 1'b1;
        txn_ce <= word_ce;
        txn_cmds <= (word_kind == PHY_CMD) ? (MAX_CMDS * 8)'(word_byte) : (MAX_CMDS * 8)'(OP_STATUS_ENH);
        txn_cmd_count <= CMD_COUNT_W'(1);
        txn_addr_after <= CMD_COUNT_W'(1);
        txn_addr_count <= (word_kind == PHY_CMD) ? '0 : ADDR_COUNT_W'(STATUS_ENH_ADDRS);
        txn_addrs <= '0;
        txn_din_words <= '0;
        txn_dout_words <= dout_words[c];
        txn_start <= cycle;
        txn_end <= cycle;
        txn_flags <= word_flags;
        dout_words[c] <= '0;
      end

      // Hand over a closed operation
      if (phy_tx_valid && word_ce_ok && close_op) begin : hand_over
        logic [  MAX_CMDS*8-1:0] cmds;
        logic [ CMD_COUNT_W-1:0] cmd_count;
        logic [ MAX_ADDRS*8-1:0] addrs;
        logic [ADDR_COUNT_W-1:0] addr_count;
        logic [ CMD_COUNT_W-1:0] addr_after;
        logic [WORD_COUNT_W-1:0] din_words;
        logic [            63:0] start;
        logic [             7:0] closing;
        logic [            23:0] row;

        // A command that opens and closes an operation in one word starts from empty
        if (op_open[c]) begin
          cmds = op_cmds[c];
          cmd_count = op_cmd_count[c];
          addrs = op_addrs[c];
          addr_count = op_addr_count[c];
          addr_after = op_addr_after[c];
          din_words = op_din_words[c];
          start = op_start[c];
        end else begin
          cmds = '0;
          cmd_count = '0;
          addrs = '0;
          addr_count = '0;
          addr_after = '0;
          din_words = '0;
          start = cycle;
        end
        if (word_kind == PHY_CMD) begin
          cmds[8*cmd_count+:8] = word_byte;
          cmd_count = cmd_count + 1'b1;
        end
        if (word_kind == PHY_ADDR) begin
          addrs[8*addr_count+:8] = word_byte;
          if (addr_count == '0) begin
            addr_after = cmd_count;
          end
          addr_count = addr_count + 1'b1;
        end

        txn_seq <= txn_seq + 1'b1;
        txn_status_op <= 1'b0;
        txn_ce <= word_ce;
        txn_cmds <= cmds;
        txn_cmd_count <= cmd_count;
        txn_addr_after <= addr_after;
        txn_addrs <= addrs;
        txn_addr_count <= addr_count;
        txn_din_words <= din_words + WORD_COUNT_W'(word_kind == PHY_DIN);
        txn_din <= op_din[c];
        if (word_kind == PHY_DIN) begin
          txn_din[32*din_words+:32] <= phy_tx.data;
        end
        txn_dout_words <= dout_words[c];
        txn_start <= start;
        txn_end <= cycle;
        txn_flags <= op_flags[c] | word_flags;
        op_open[c] <= 1'b0;
        op_flags[c] <= '0;
        if (word_kind != PHY_DOUT) begin
          dout_words[c] <= '0;
        end else begin
          dout_words[c] <= 32'd1;
        end

        // Die-side effects of the closed operation
        closing = cmds[8*(cmd_count-1'b1)+:8];
        row = addrs[39:16];
        if (word_kind == PHY_CMD && is_busy_cmd(closing, cfg_vendor_mask)) begin
          busy_hold[c] <= 1'b1;
          if (closing == OP_READ_MULTI || closing == OP_ERASE_MULTI) begin
            quiet_until[c] <= cycle + 64'(cfg_t_wb) + 64'(cfg_t_feat) * 64'd8;
          end else begin
            channel_quiet_until <= cycle + 64'(cfg_t_wb);
          end
        end
        if (word_kind == PHY_CMD && is_page_cmd(closing)) begin
          mode[c] <= MODE_PAGE;
          column[c] <= (addr_count >= ADDR_COUNT_W'(2)) ? addrs[15:0] : '0;
          cw_words[c] <= '0;
          if (addr_count >= ADDR_COUNT_W'(5)) begin
            plane_sel[c] <= row[cfg_plane_bit];
          end
        end
        if (cmds[7:0] == OP_SET_FEAT && addr_count != '0 && word_kind == PHY_DIN) begin
          feature[c][addrs[7:0]] <= phy_tx.data;
          channel_feature_until  <= cycle + 64'(cfg_t_feat) * 64'd8;
        end
        if (cmds[7:0] == OP_GET_FEAT && addr_count != '0) begin
          mode[c] <= MODE_FEATURE;
          feat_sel[c] <= addrs[7:0];
          feature_ready_at[c] <= cycle + 64'(cfg_t_feat) * 64'd8 + 64'(cfg_t_rr);
        end
      end else if (phy_tx_valid && word_ce_ok) begin
        op_flags[c] <= op_flags[c] | (word_flags & ~NOT_VIOLATIONS);
      end
    end
  end

  assign phy_rx_valid = rx_valid_pipe[RX_LATENCY-1];
  assign phy_rx_data  = rx_data_pipe[RX_LATENCY-1];

  // Page data words and finished codewords for the meter
  logic                           meter_page_word;
  logic                           meter_codeword_done;
  logic [$clog2(CW_PER_PAGE)-1:0] meter_codeword_index;

  assign meter_page_word = phy_tx_valid && word_ce_ok && word_kind == PHY_DOUT
      && mode[word_ce] == MODE_PAGE && 32'(column[word_ce]) + 4 <= PAGE_BYTES;
  assign meter_codeword_done = meter_page_word && cw_words[word_ce] == 9'(BEATS_PER_CW - 1);
  assign meter_codeword_index = $clog2(CW_PER_PAGE)'(32'(column[word_ce]) / (4 * BEATS_PER_CW));

  anf_tb_phy_meter #(
      .CES(CES),
      .PLANES(PLANES),
      .CE_INDEX_W(CE_INDEX_W),
      .CAUSES(METER_CAUSES)
  ) u_meter (
      .clk(clk),
      .tb_rst_n(tb_rst_n),
      .cycle(cycle),
      .word_valid(phy_tx_valid && word_ce_ok),
      .word_kind(word_kind),
      .word_byte(word_byte),
      .word_ce(word_ce),
      .page_word(meter_page_word),
      .codeword_done(meter_codeword_done),
      .codeword_ce(word_ce),
      .codeword_plane(plane_sel[word_ce]),
      .codeword_index(meter_codeword_index),
      .load_now(meter_load_now),
      .load_ce(meter_load_ce),
      .load_plane(meter_load_plane),
      .die_busy(die_busy),
      .op_open(op_open),
      .axi_write_held(axi_write_held),
      .enable(cfg_meter_enable),
      .window_cycles(cfg_meter_window),
      .t_rhw(cfg_t_rhw),
      .t_ccs(cfg_t_ccs),
      .t_whr(cfg_t_whr),
      .t_wb(cfg_t_wb),
      .t_feat(cfg_t_feat),
      .suspend_program(cfg_suspend_program),
      .suspend_erase(cfg_suspend_erase),
      .window_seq(meter_window_seq),
      .window_totals(meter_window_totals),
      .totals(meter_totals),
      .totals_at_last_data(meter_last_totals),
      .first_data_cycle(meter_first_cycle),
      .last_data_cycle(meter_last_cycle)
  );

`ifndef SYNTHESIS
  initial begin
    assert (RX_LATENCY >= 1 && RX_LATENCY <= PHY_RX_LATENCY_MAX);
    assert (CES <= 8);
  end
`endif

endmodule
