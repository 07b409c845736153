// Register table window

module anf_regs_table
  import anf_pkg::*;
#(
    parameter int unsigned TBL_INDEX_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic write_command,
    input logic read_command,
    input logic index_write,
    input logic data_lo_write,
    input logic data_hi_write,
    input logic status_write,
    input logic [31:0] write_bits,
    input logic [31:0] strobe_mask,
    input anf_table_e table_id,
    input logic auto_inc,
    output logic tbl_wr_valid,
    output anf_tbl_wr_t tbl_wr,
    output logic tbl_rd_valid,
    output anf_tbl_rd_t tbl_rd,
    input logic [TBL_SOURCES-1:0] tbl_rsp_valid,
    input logic [TBL_SOURCES-1:0][63:0] tbl_rsp_data,
    output logic [TBL_INDEX_W-1:0] tbl_index_q,
    output logic [63:0] tbl_data_q,
    output logic tbl_busy,
    output logic tbl_timeout
);

  localparam int unsigned TBL_TIMEOUT = 64;
  localparam int unsigned TBL_TIMER_W = $clog2(TBL_TIMEOUT);
  localparam int unsigned CHAN_INDEX_W = $clog2(CHAN_TBL_ENTRIES);
  localparam int unsigned CHAN_VALUE_W = 8;

  logic [ TBL_TIMER_W-1:0] tbl_timer;
  logic                    chan_answer;
  logic                    tbl_answer;
  logic [            63:0] tbl_answer_data;
  logic [CHAN_VALUE_W-1:0] chan_shadow     [CHAN_TBL_ENTRIES];

  // Merge the answers
  assign tbl_answer = chan_answer || (|tbl_rsp_valid);

  always_comb begin
    tbl_answer_data = chan_answer ? 64'(chan_shadow[tbl_index_q[CHAN_INDEX_W-1:0]]) : '0;
    for (int source = 0; source < TBL_SOURCES; source++) begin
      if (tbl_rsp_valid[source]) begin
        tbl_answer_data = tbl_answer_data | tbl_rsp_data[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_index_q  <= '0;
      tbl_data_q   <= '0;
      tbl_busy     <= 1'b0;
      tbl_timeout  <= 1'b0;
      tbl_timer    <= '0;
      tbl_wr_valid <= 1'b0;
      tbl_wr       <= '0;
      tbl_rd_valid <= 1'b0;
      tbl_rd       <= '0;
      chan_answer  <= 1'b0;
    end else begin
      tbl_wr_valid <= 1'b0;
      tbl_rd_valid <= 1'b0;
      chan_answer  <= 1'b0;

      // Issue commands
      if (write_command) begin
        tbl_wr_valid <= 1'b1;
        tbl_wr       <= '{table_id: table_id, index: tbl_index_q, data: tbl_data_q};
        if (auto_inc) begin
          tbl_index_q <= tbl_index_q + 1'b1;
        end
      end
      if (read_command) begin
        tbl_busy  <= 1'b1;
        tbl_timer <= '0;
        if (table_id == TBL_CHAN_OP) begin
          chan_answer <= 1'b1;
        end else begin
          tbl_rd_valid <= 1'b1;
          tbl_rd       <= '{table_id: table_id, index: tbl_index_q};
        end
      end

      // Wait for the owner
      if (tbl_busy) begin
        tbl_timer <= tbl_timer + 1'b1;
        if (tbl_answer) begin
          tbl_busy   <= 1'b0;
          tbl_data_q <= tbl_answer_data;
          if (auto_inc) begin
            tbl_index_q <= tbl_index_q + 1'b1;
          end
        end else if (tbl_timer == TBL_TIMER_W'(TBL_TIMEOUT - 1)) begin
          tbl_busy    <= 1'b0;
          tbl_timeout <= 1'b1;
        end
      end

      // Apply APB writes
      if (index_write) begin
        tbl_index_q <= (tbl_index_q & ~strobe_mask[TBL_INDEX_W-1:0]) | write_bits[TBL_INDEX_W-1:0];
      end
      if (data_lo_write) begin
        tbl_data_q[31:0] <= (tbl_data_q[31:0] & ~strobe_mask) | write_bits;
      end
      if (data_hi_write) begin
        tbl_data_q[63:32] <= (tbl_data_q[63:32] & ~strobe_mask) | write_bits;
      end
      if (status_write && write_bits[1]) begin
        tbl_timeout <= 1'b0;
      end
    end
  end

  // Keep the channel table for reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < CHAN_TBL_ENTRIES; entry++) begin
        chan_shadow[entry] <= '0;
      end
    end else if (tbl_wr_valid && tbl_wr.table_id == TBL_CHAN_OP &&
                 tbl_wr.index < TBL_INDEX_W'(CHAN_TBL_ENTRIES)) begin
      chan_shadow[tbl_wr.index[CHAN_INDEX_W-1:0]] <= tbl_wr.data[CHAN_VALUE_W-1:0];
    end
  end

`ifndef SYNTHESIS
  table_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_wr_valid && tbl_rd_valid));
  table_read_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rd_valid |-> tbl_busy);
  table_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({chan_answer, tbl_rsp_valid}));
`endif

endmodule
