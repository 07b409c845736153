// Staging exit CRC over whole rows

module anf_stage_crc
  import anf_pkg::*;
  import anf_ldpc_pkg::*;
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
  localparam int unsigned TAG_W = 96;

  logic             fold_valid;
  logic             fold_last;
  logic [ ID_W-1:0] fold_id;
  logic [CRC_W-1:0] row_crc;
  logic [CRC_W-1:0] state;
  logic             state_done;
  logic [CRC_W-1:0] final_crc;

  // Fold the rows, the state settles a cycle after each row
  anf_crc #(
      .DATA_W(STG_ROW_W)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .valid(row_valid),
      .first(row_first),
      .short_word(1'b0),
      .data(row_data),
      .crc(row_crc)
  );

  assign state = ~row_crc;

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
    end else begin
      fold_valid  <= row_valid;
      state_done  <= fold_valid && fold_last;
      check_valid <= state_done;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid) begin
      fold_last <= row_last;
      fold_id   <= row_id;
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
