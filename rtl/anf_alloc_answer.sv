// Table window answers

module anf_alloc_answer
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic rd_ok,
    input logic rd_in_range,
    input anf_tbl_rd_t tbl_rd,
    input logic [CFG.channels*CFG.ces-1:0] bad_read_data,
    input logic [CFG.channels*CFG.ces-1:0] pending_read_data,
    input anf_sb_entry_t state_read_data,
    input logic [63:0] grown_read_data,
    input logic [STREAMS-1:0][BLOCK_W-1:0] stream_block,
    input logic [STREAMS-1:0][WRITTEN_W-1:0] stream_written,
    output logic tbl_rsp_valid,
    output logic [63:0] tbl_rsp_data
);

  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned PENDING_BIT = 12;
  localparam int unsigned STREAM_BIT = 2;
  localparam int unsigned WRITTEN_LSB = 16;

  logic                        rsp_stage;
  logic                        rsp_range;
  anf_table_e                  rsp_table;
  logic                        rsp_pending;
  logic          [BLOCK_W-1:0] rsp_block;
  logic          [       63:0] rsp_data;
  anf_sb_entry_t               rsp_entry;

  // Show the live wordline count of an open superblock
  always_comb begin
    rsp_entry = state_read_data;
    if (state_read_data.state == SB_OPEN && stream_block[state_read_data.stream] == rsp_block) begin
      rsp_entry.written = stream_written[state_read_data.stream];
    end
  end

  // Answer table reads two cycles later
  always_comb begin
    rsp_data = '0;
    case (rsp_table)
      TBL_BAD_DIE: begin
        rsp_data[DIES-1:0] = rsp_pending ? pending_read_data : bad_read_data;
      end
      TBL_SB_STATE: begin
        rsp_data[1:0] = rsp_entry.state;
        rsp_data[STREAM_BIT] = rsp_entry.stream;
        rsp_data[WRITTEN_LSB+:WRITTEN_W] = rsp_entry.written;
      end
      default: begin
        rsp_data = grown_read_data;
      end
    endcase
    if (!rsp_range) begin
      rsp_data = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_stage     <= 1'b0;
      rsp_range     <= 1'b0;
      rsp_table     <= TBL_BAD_DIE;
      rsp_pending   <= 1'b0;
      rsp_block     <= '0;
      tbl_rsp_valid <= 1'b0;
      tbl_rsp_data  <= '0;
    end else begin
      rsp_stage     <= rd_ok;
      rsp_range     <= rd_in_range;
      rsp_table     <= tbl_rd.table_id;
      rsp_pending   <= tbl_rd.index[PENDING_BIT];
      rsp_block     <= BLOCK_W'(tbl_rd.index);
      tbl_rsp_valid <= rsp_stage;
      tbl_rsp_data  <= rsp_data;
    end
  end

endmodule
