// Staging exit CRC over whole rows

module anf_stage_crc
  import anf_pkg::*;
  import anf_ldpc_pkg::*;
  import anf_crc_pkg::CRC_INIT;
#(
    parameter int unsigned ID_W = 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // rows of one codeword, row 0 first
    input  logic                     row_valid,
    input  logic                     row_first,
    input  logic                     row_last,
    input  logic     [     ID_W-1:0] row_id,
    input  logic     [STG_ROW_W-1:0] row_data,
    // tag of the codeword whose rows are all folded in
    output logic     [     ID_W-1:0] tag_id,
    input  anf_tag_t                 tag,
    // result, three cycles after the last row
    output logic                     check_valid,
    output logic     [     ID_W-1:0] check_id,
    output logic                     check_match
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned CHUNKS = 4;
  localparam int unsigned CHUNK_W = STG_ROW_W / CHUNKS;
  localparam int unsigned TAG_W = 96;

  typedef logic [CRC_W-1:0][CRC_W-1:0] matrix_t;

  // Square a state matrix, which advances the state over twice the bits
  function automatic matrix_t square(matrix_t base);
    matrix_t result;
    for (int i = 0; i < CRC_W; i++) begin
      result[i] = '0;
      for (int k = 0; k < CRC_W; k++) begin
        if (base[i][k]) begin
          result[i] = result[i] ^ base[k];
        end
      end
    end
    return result;
  endfunction

  function automatic matrix_t state_over_row();
    matrix_t base;
    for (int i = 0; i < CRC_W; i++) begin
      base[i] = CRC_STATE_256[i];
    end
    return square(square(base));
  endfunction

  localparam matrix_t STATE_ROW = state_over_row();

  logic                         fold_valid;
  logic                         fold_first;
  logic                         fold_last;
  logic [  ID_W-1:0]            fold_id;
  logic [CHUNKS-1:0][CRC_W-1:0] partial;
  logic [CHUNKS-1:0][CRC_W-1:0] partial_next;
  logic [ CRC_W-1:0]            term;
  logic [ CRC_W-1:0]            state;
  logic [ CRC_W-1:0]            state_base;
  logic [ CRC_W-1:0]            state_next;
  logic                         state_done;
  logic [ CRC_W-1:0]            final_crc;

  // Fold each quarter of the row on its own
  always_comb begin
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      for (int i = 0; i < CRC_W; i++) begin
        partial_next[chunk][i] = ^(CRC_DATA_1024[i][chunk*CHUNK_W+:CHUNK_W]
            & row_data[chunk*CHUNK_W+:CHUNK_W]);
      end
    end
  end

  // Combine the quarters
  always_comb begin
    term = '0;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      term = term ^ partial[chunk];
    end
  end

  // Advance the state over the row
  assign state_base = fold_first ? CRC_INIT : state;

  always_comb begin
    for (int i = 0; i < CRC_W; i++) begin
      state_next[i] = ^(STATE_ROW[i] & state_base) ^ term[i];
    end
  end

  // Append the first 96 tag bits and invert
  always_comb begin
    for (int i = 0; i < CRC_W; i++) begin
      final_crc[i] = !(^(CRC_STATE_96[i] & state)
          ^ ^(CRC_DATA_1024[i][STG_ROW_W-1-:TAG_W] & tag[TAG_W-1:0]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_valid  <= 1'b0;
      state_done  <= 1'b0;
      check_valid <= 1'b0;
      state       <= CRC_INIT;
    end else begin
      fold_valid  <= row_valid;
      state_done  <= fold_valid && fold_last;
      check_valid <= state_done;
      if (fold_valid) begin
        state <= state_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid) begin
      fold_first <= row_first;
      fold_last  <= row_last;
      fold_id    <= row_id;
      partial    <= partial_next;
    end
    if (fold_valid) begin
      tag_id <= fold_id;
    end
    if (state_done) begin
      check_id    <= tag_id;
      check_match <= final_crc == tag.crc;
    end
  end

`ifndef SYNTHESIS
  first_starts :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid && row_last |-> !row_first);
`endif

endmodule
