// Exit CRC stand-in for the gate proof

// Keeps the timing and the buffer ids of anf_stage_crc and leaves the result
// free, so the gate is proved for every CRC outcome.
module anf_stage_crc
  import anf_pkg::*;
#(
    parameter int unsigned ID_W = 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     row_valid,
    input  logic                     row_first,
    input  logic                     row_last,
    input  logic     [     ID_W-1:0] row_id,
    input  logic     [STG_ROW_W-1:0] row_data,
    output logic     [     ID_W-1:0] tag_id,
    input  anf_tag_t                 tag,
    output logic                     check_valid,
    output logic     [     ID_W-1:0] check_id,
    output logic                     check_match
);

  (* anyseq *) logic result;

  logic            fold_valid;
  logic            fold_last;
  logic [ID_W-1:0] fold_id;
  logic            state_done;
  logic            unused_inputs;

  assign unused_inputs = ^{row_first, row_data, tag};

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
      check_match <= result;
    end
  end

endmodule
