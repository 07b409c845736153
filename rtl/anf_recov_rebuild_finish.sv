// Stripe rebuild finish: CRC and tag check, rows to staging

module anf_recov_rebuild_finish
  import anf_pkg::*;
#(
    parameter  anf_cfg_t    CFG       = ANF_CFG_FULL,
    localparam int unsigned CONTEXTS  = CFG.recov_contexts,
    localparam int unsigned CONTEXT_W = (CONTEXTS <= 1) ? 1 : $clog2(CONTEXTS),
    localparam int unsigned ROW_W     = $clog2(STG_ROWS_PER_CW)
) (
    input logic clk,
    input logic rst_n,

    // Contexts whose peers are all in, and their state
    input logic         [CONTEXTS-1:0] finished,
    input logic         [CONTEXTS-1:0] failed,
    input anf_cw_desc_t [CONTEXTS-1:0] context_desc,
    input anf_tag_t     [CONTEXTS-1:0] tag_sum,

    // Reads of the sums, which peer rows take first
    input  logic                           peer_wr_valid,
    output logic                           sum_read,
    output logic [CONTEXT_W+ROW_W-1:0]     sum_read_addr,
    input  logic [      STG_ROW_W-1:0]     sum_read_data,

    // Rebuilt codewords to staging, and the end of the context
    output logic           stg_wr_valid,
    input  logic           stg_wr_ready,
    output anf_stg_wr_t    stg_wr,
    output logic           result_valid,
    input  logic           result_ready,
    output anf_cw_result_t result,
    output logic           rebuild_end_valid,
    input  logic           rebuild_end_ready,
    output logic [RECOV_W-1:0] rebuild_end_context,
    output logic           rebuild_success
);

  localparam int unsigned ROWS = STG_ROWS_PER_CW;
  localparam int unsigned CRC_BYTES = 12;
  localparam int unsigned CRC_WAIT = 2;

  typedef enum logic [2:0] {
    FIN_IDLE,
    FIN_CRC,
    FIN_CHECK,
    FIN_DECIDE,
    FIN_ROWS,
    FIN_RESULT,
    FIN_END
  } finish_state_e;

  finish_state_e                   finish_state;
  logic            [CONTEXT_W-1:0] finish_context;
  logic            [CONTEXT_W-1:0] finish_pick;
  logic            [      ROW_W:0] finish_row;
  logic                            finish_read;
  logic                            finish_read_q;
  logic            [    ROW_W-1:0] finish_read_row;
  logic            [          1:0] finish_wait;
  logic                            crc_valid;
  logic                            crc_first;
  logic                            crc_short;
  logic            [STG_ROW_W-1:0] crc_data;
  logic            [         31:0] crc;
  logic            [         31:0] crc_value;
  anf_tag_t                        finish_tag;
  anf_dec_status_e                 finish_status;
  // The descriptor copy is read a field at a time
  /* verilator lint_off UNUSEDSIGNAL */
  anf_cw_desc_t                    finish_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    finish_pick = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (finished[c]) begin
        finish_pick = CONTEXT_W'(c);
      end
    end
  end

  assign finish_read = !peer_wr_valid && finish_row != (ROW_W + 1)'(ROWS)
      && (finish_state == FIN_CRC || (finish_state == FIN_ROWS && !finish_read_q
      && (!stg_wr_valid || stg_wr_ready)));

  // Feed the eight rows, then tag bytes 0 to 11 as the short row
  assign crc_valid = (finish_state == FIN_CRC && finish_read_q)
      || (finish_state == FIN_CRC && !finish_read_q && finish_row == (ROW_W + 1)'(ROWS));
  assign crc_first = finish_read_q && finish_read_row == '0;
  assign crc_short = !finish_read_q;
  assign crc_data = finish_read_q ? sum_read_data : STG_ROW_W'(finish_tag[CRC_BYTES*8-1:0]);

  anf_crc #(
      .DATA_W(1024)
  ) crc_unit (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (crc_valid),
      .first     (crc_first),
      .short_word(crc_short),
      .data      (crc_data),
      .crc       (crc)
  );

  // A GC read does not know its LPN, so only its codeword index is checked
  always_comb begin
    if (crc_value != finish_tag.crc) begin
      finish_status = DEC_CRC;
    end else if ((finish_desc.rclass != RC_GC && finish_tag.lpn != finish_desc.lpn)
        || finish_tag.cw_index != finish_desc.cw_index) begin
      finish_status = DEC_TAG;
    end else begin
      finish_status = DEC_OK;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_state    <= FIN_IDLE;
      finish_context  <= '0;
      finish_row      <= '0;
      finish_read_q   <= 1'b0;
      finish_wait     <= '0;
      stg_wr_valid    <= 1'b0;
      result_valid    <= 1'b0;
      rebuild_success <= 1'b0;
    end else begin
      finish_read_q   <= finish_read;
      rebuild_success <= result_valid && result_ready && result.status == DEC_OK;
      if (finish_read) begin
        finish_row <= finish_row + 1'b1;
      end
      if (stg_wr_valid && stg_wr_ready) begin
        stg_wr_valid <= 1'b0;
      end
      if (finish_state == FIN_ROWS && finish_read_q) begin
        stg_wr_valid <= 1'b1;
      end
      case (finish_state)
        FIN_IDLE: begin
          finish_row <= '0;
          if (|finished) begin
            finish_context <= finish_pick;
            finish_state   <= failed[finish_pick] ? FIN_RESULT : FIN_CRC;
            result_valid   <= failed[finish_pick];
          end
        end
        FIN_CRC: begin
          if (crc_valid && crc_short) begin
            finish_wait  <= '0;
            finish_state <= FIN_CHECK;
          end
        end
        FIN_CHECK: begin
          finish_wait <= finish_wait + 1'b1;
          if (finish_wait == 2'(CRC_WAIT)) begin
            finish_state <= FIN_DECIDE;
          end
        end
        FIN_DECIDE: begin
          finish_row <= '0;
          if (finish_status == DEC_OK) begin
            finish_state <= FIN_ROWS;
          end else begin
            finish_state <= FIN_RESULT;
            result_valid <= 1'b1;
          end
        end
        FIN_ROWS: begin
          if (finish_row == (ROW_W + 1)'(ROWS) && !finish_read_q && !stg_wr_valid) begin
            finish_state <= FIN_RESULT;
            result_valid <= 1'b1;
          end
        end
        FIN_RESULT: begin
          if (result_ready) begin
            result_valid <= 1'b0;
            finish_state <= FIN_END;
          end
        end
        FIN_END: begin
          if (rebuild_end_ready) begin
            finish_state <= FIN_IDLE;
          end
        end
        default: finish_state <= FIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (finish_read) begin
      finish_read_row <= finish_row[ROW_W-1:0];
    end
    if (finish_state == FIN_IDLE) begin
      finish_desc <= context_desc[finish_pick];
      finish_tag  <= tag_sum[finish_pick];
    end
    if (finish_state == FIN_CHECK && finish_wait == 2'(CRC_WAIT)) begin
      crc_value <= crc;
    end
    if (finish_state == FIN_ROWS && finish_read_q) begin
      stg_wr.stg_slot <= finish_desc.stg_slot;
      stg_wr.cw_index <= finish_desc.cw_index;
      stg_wr.row      <= finish_read_row;
      stg_wr.data     <= sum_read_data;
    end
    if (finish_state == FIN_IDLE) begin
      result.desc       <= context_desc[finish_pick];
      result.status     <= DEC_FAIL;
      result.errors     <= '0;
      result.iterations <= '0;
      result.tag        <= '0;
    end
    if (finish_state == FIN_DECIDE) begin
      result.status <= finish_status;
      result.tag    <= finish_tag;
    end
  end

  assign rebuild_end_valid = finish_state == FIN_END;
  assign rebuild_end_context = RECOV_W'(finish_context);
  assign sum_read = finish_read;
  assign sum_read_addr = {finish_context, finish_row[ROW_W-1:0]};

`ifndef SYNTHESIS
  hold_stg_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_wr_valid && !stg_wr_ready |=> stg_wr_valid && $stable(
      stg_wr
  ));
  hold_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_ready |=> result_valid && $stable(
      result
  ));
  rows_before_result :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !stg_wr_valid);
  pick_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish_state == FIN_IDLE && |finished |-> finished[finish_pick]);
`endif

endmodule
