// Bus time meter of one channel

module anf_tb_phy_meter
  import anf_pkg::*;
#(
    parameter int unsigned CES = 4,
    parameter int unsigned PLANES = 2,
    parameter int unsigned CE_INDEX_W = 2,
    parameter int unsigned CAUSES = 9,
    parameter int unsigned CW_INDEX_W = $clog2(CW_PER_PAGE)
) (
    input  logic                           clk,
    input  logic                           tb_rst_n,
    input  logic          [          63:0] cycle,
    input  logic                           word_valid,
    input  anf_phy_kind_e                  word_kind,
    input  logic          [           7:0] word_byte,
    input  logic          [CE_INDEX_W-1:0] word_ce,
    input  logic                           page_word,
    input  logic                           codeword_done,
    input  logic          [CE_INDEX_W-1:0] codeword_ce,
    input  logic                           codeword_plane,
    input  logic          [CW_INDEX_W-1:0] codeword_index,
    input  logic                           load_now,
    input  logic          [CE_INDEX_W-1:0] load_ce,
    input  logic                           load_plane,
    input  logic                           die_busy           [CES],
    input  logic                           op_open            [CES],
    input  logic                           axi_write_held,
    input  logic                           enable,
    input  logic          [          31:0] window_cycles,
    input  logic          [           7:0] t_rhw,
    input  logic          [           7:0] t_ccs,
    input  logic          [           7:0] t_whr,
    input  logic          [           7:0] t_wb,
    input  logic          [           7:0] t_feat,
    input  logic          [           7:0] suspend_program,
    input  logic          [           7:0] suspend_erase,
    output logic          [          31:0] window_seq,
    output logic          [ CAUSES*32-1:0] window_totals,
    output logic          [ CAUSES*32-1:0] totals,
    output logic          [ CAUSES*32-1:0] totals_at_last_data,
    output logic          [          63:0] first_data_cycle,
    output logic          [          63:0] last_data_cycle
);

  // Causes of a bus cycle, in the order of the packed counters
  localparam int unsigned C_DATA = 0;
  localparam int unsigned C_COMMAND = 1;
  localparam int unsigned C_GAP = 2;
  localparam int unsigned C_SUSPEND = 3;
  localparam int unsigned C_AXI_HELD = 4;
  localparam int unsigned C_NOT_STARTED = 5;
  localparam int unsigned C_PAUSED = 6;
  localparam int unsigned C_ARRAY_BUSY = 7;
  localparam int unsigned C_NO_WORK = 8;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned OWED_W = CW_PER_PAGE;

  localparam logic [7:0] OP_READ_MODE = 8'h00;
  localparam logic [7:0] OP_COLUMN_CHANGE = 8'h05;
  localparam logic [7:0] OP_COLUMN_CHANGE_ENH = 8'h06;
  localparam logic [7:0] OP_COLUMN_END = 8'hE0;
  localparam logic [7:0] OP_STATUS = 8'h70;
  localparam logic [7:0] OP_STATUS_ENH = 8'h78;
  localparam logic [7:0] OP_SET_FEAT = 8'hEF;

  logic [COUNT_W-1:0] count        [CAUSES];
  logic [COUNT_W-1:0] held         [CAUSES];
  logic [ OWED_W-1:0] owed         [   CES] [PLANES];
  logic               started      [   CES];
  logic [        1:0] out_codewords[   CES];
  logic               running;
  logic               suspend_stop;
  logic [       63:0] gap_until;
  logic [       63:0] rhw_until;
  logic               page_seen;
  logic [       31:0] window_count;
  logic [        7:0] last_cmd;

  logic               any_open;
  logic               any_busy;
  logic               any_ready;
  logic               any_fresh;
  logic               in_rhw;
  logic [        3:0] cause;

  // Classify this cycle
  always_comb begin
    any_open  = 1'b0;
    any_busy  = 1'b0;
    any_ready = 1'b0;
    any_fresh = 1'b0;
    for (int ce = 0; ce < CES; ce++) begin
      logic owes;
      owes = 1'b0;
      for (int plane = 0; plane < PLANES; plane++) begin
        owes |= owed[ce][plane] != '0;
      end
      any_open |= op_open[ce];
      any_busy |= die_busy[ce];
      // A die whose last data out moved one codeword served a recovery read, and the rest
      // of its page is not wanted. A host data out that pauses after its first codeword
      // is counted the same way.
      if (owes && !die_busy[ce] && out_codewords[ce] != 2'd1) begin
        any_ready = 1'b1;
        any_fresh |= !started[ce];
      end
    end
    in_rhw = page_seen && cycle <= rhw_until;

    if (page_word) begin
      cause = 4'(C_DATA);
    end else if (word_valid || any_open) begin
      cause = 4'(C_COMMAND);
    end else if (cycle < gap_until) begin
      cause = 4'(C_GAP);
    end else if (suspend_stop) begin
      cause = 4'(C_SUSPEND);
    end else if (any_ready && axi_write_held) begin
      cause = 4'(C_AXI_HELD);
    end else if (any_fresh) begin
      cause = 4'(C_NOT_STARTED);
    end else if (any_ready) begin
      cause = 4'(C_PAUSED);
    end else if (any_busy) begin
      cause = 4'(C_ARRAY_BUSY);
    end else begin
      cause = 4'(C_NO_WORK);
    end
  end

  always_ff @(posedge clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      for (int index = 0; index < CAUSES; index++) begin
        count[index] <= '0;
        held[index]  <= '0;
      end
      for (int ce = 0; ce < CES; ce++) begin
        started[ce] <= 1'b0;
        out_codewords[ce] <= '0;
        for (int plane = 0; plane < PLANES; plane++) begin
          owed[ce][plane] <= '0;
        end
      end
      running <= 1'b0;
      suspend_stop <= 1'b0;
      gap_until <= '0;
      rhw_until <= '0;
      page_seen <= 1'b0;
      window_count <= '0;
      window_seq <= '0;
      window_totals <= '0;
      totals_at_last_data <= '0;
      first_data_cycle <= '0;
      last_data_cycle <= '0;
      last_cmd <= '0;
    end else begin : step
      logic [COUNT_W-1:0] next_count[CAUSES];
      logic [COUNT_W-1:0] held_sum;
      logic               counting;

      for (int index = 0; index < CAUSES; index++) begin
        next_count[index] = count[index];
      end
      held_sum = '0;
      for (int index = 0; index < CAUSES; index++) begin
        held_sum += held[index];
      end
      counting = enable && (running || page_word);

      // Track the page data each die still owes
      if (load_now) begin
        owed[load_ce][load_plane] <= '1;
        started[load_ce] <= 1'b0;
        out_codewords[load_ce] <= '0;
      end
      if (codeword_done) begin
        owed[codeword_ce][codeword_plane][codeword_index] <= 1'b0;
        started[codeword_ce] <= 1'b1;
        if (out_codewords[codeword_ce] != 2'd2) begin
          out_codewords[codeword_ce] <= out_codewords[codeword_ce] + 1'b1;
        end
      end
      if (word_valid && word_kind == PHY_CMD && word_byte == OP_COLUMN_END) begin
        out_codewords[word_ce] <= '0;
      end

      // Drop the owed data of a die that starts another operation
      if (word_valid && word_kind == PHY_CMD) begin
        last_cmd <= word_byte;
        if (!(word_byte inside {OP_READ_MODE, OP_COLUMN_CHANGE, OP_COLUMN_CHANGE_ENH, OP_COLUMN_END,
                                OP_STATUS, OP_STATUS_ENH})) begin
          for (int plane = 0; plane < PLANES; plane++) begin
            owed[word_ce][plane] <= '0;
          end
        end
      end

      // Open the timing gaps that follow this word
      if (word_valid && word_kind == PHY_CMD) begin
        if (word_byte == OP_COLUMN_END) begin
          gap_until <= cycle + 64'(t_ccs) + 64'd1;
        end else if (word_byte == OP_STATUS) begin
          gap_until <= cycle + 64'(t_whr) + 64'd1;
        end else if (!(word_byte inside {OP_READ_MODE, OP_COLUMN_CHANGE, OP_COLUMN_CHANGE_ENH,
                                         OP_STATUS_ENH, OP_SET_FEAT})) begin
          gap_until <= cycle + 64'(t_wb) + 64'd1;
        end
      end
      if (word_valid && word_kind == PHY_ADDR && last_cmd == OP_STATUS_ENH) begin
        gap_until <= cycle + 64'(t_whr) + 64'd1;
      end
      if (word_valid && word_kind == PHY_DIN && last_cmd == OP_SET_FEAT) begin
        gap_until <= cycle + 64'(t_feat) * 64'd8 + 64'd1;
      end

      // Open a suspend stop while a die still owes page data
      if (word_valid && word_kind == PHY_CMD && (word_byte == suspend_program
                                                 || word_byte == suspend_erase)) begin
        suspend_stop <= any_ready;
      end else if (page_word) begin
        suspend_stop <= 1'b0;
      end

      // Count the cycle
      if (counting) begin
        running <= 1'b1;
        if (!running) begin
          first_data_cycle <= cycle;
        end
        if (page_word) begin
          // Idle cycles just after the last data word were a t_RHW gap only if no data follows
          for (int index = 0; index < CAUSES; index++) begin
            next_count[index] += held[index];
            held[index] <= '0;
          end
          next_count[C_DATA] += 1'b1;
          rhw_until <= cycle + 64'(t_rhw);
          page_seen <= 1'b1;
          last_data_cycle <= cycle;
        end else if (word_valid) begin
          next_count[C_GAP] += held_sum;
          for (int index = 0; index < CAUSES; index++) begin
            held[index] <= '0;
          end
          next_count[C_COMMAND] += 1'b1;
        end else if (in_rhw && cause >= 4'(C_SUSPEND)) begin
          held[cause] <= held[cause] + 1'b1;
        end else begin
          next_count[cause] += 1'b1;
        end
        for (int index = 0; index < CAUSES; index++) begin
          count[index] <= next_count[index];
        end
        if (page_word) begin
          for (int index = 0; index < CAUSES; index++) begin
            totals_at_last_data[COUNT_W*index+:COUNT_W] <= next_count[index];
          end
        end

        // Latch the totals at every window boundary
        if (window_count + 1'b1 >= window_cycles) begin
          window_count <= '0;
          window_seq   <= window_seq + 1'b1;
          for (int index = 0; index < CAUSES; index++) begin
            window_totals[COUNT_W*index+:COUNT_W] <= next_count[index];
          end
        end else begin
          window_count <= window_count + 1'b1;
        end
      end
    end
  end

  for (genvar index = 0; index < CAUSES; index++) begin : g_totals
    assign totals[COUNT_W*index+:COUNT_W] = count[index];
  end

`ifndef SYNTHESIS
  // Every counted cycle has exactly one cause
  cause_in_range :
  assert property (@(posedge clk) disable iff (!tb_rst_n) cause < 4'(CAUSES));
`endif

endmodule
