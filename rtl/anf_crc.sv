// CRC-32 over wide words

module anf_crc
  import anf_ldpc_pkg::*;
  import anf_crc_pkg::CRC_INIT;
#(
    parameter int unsigned DATA_W = 1024,
    parameter bit INPUT_REG = 1'b0
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              valid,
    input  logic              first,
    input  logic              short_word,
    input  logic [DATA_W-1:0] data,
    output logic [      31:0] crc
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned SHORT_W = 96;
  localparam int unsigned TABLE_W = 1024;
  localparam logic [CRC_W-1:0] STATE_WORD[CRC_W] = (DATA_W == TABLE_W) ? CRC_STATE_1024 : CRC_STATE_256;

  if (DATA_W != 256 && DATA_W != TABLE_W) begin : g_width_check
    $error("The CRC tables cover 256-bit and 1,024-bit words only");
  end

  logic              in_valid;
  logic              in_first;
  logic              in_short;
  logic [DATA_W-1:0] in_data;
  logic              term_valid;
  logic              term_first;
  logic              term_short;
  logic [ CRC_W-1:0] term;
  logic [ CRC_W-1:0] term_next;
  logic [ CRC_W-1:0] state;
  logic [ CRC_W-1:0] state_base;
  logic [ CRC_W-1:0] state_advanced;

  // Register the word where the source drives it late
  if (INPUT_REG) begin : g_input_reg
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_valid <= 1'b0;
      end else begin
        in_valid <= valid;
      end
    end

    always_ff @(posedge clk) begin
      in_first <= first;
      in_short <= short_word;
      in_data  <= data;
    end
  end else begin : g_input_direct
    assign in_valid = valid;
    assign in_first = first;
    assign in_short = short_word;
    assign in_data  = data;
  end

  // Fold the data bits, a short word sits at the top of the table
  always_comb begin
    for (int i = 0; i < CRC_W; i++) begin
      logic [ DATA_W-1:0] full_row;
      logic [SHORT_W-1:0] short_row;
      full_row     = CRC_DATA_1024[i][TABLE_W-1-:DATA_W];
      short_row    = CRC_DATA_1024[i][TABLE_W-1-:SHORT_W];
      term_next[i] = in_short ? ^(short_row & in_data[SHORT_W-1:0]) : ^(full_row & in_data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    term_first <= in_first;
    term_short <= in_short;
    term       <= term_next;
  end

  // Advance the state over the word
  assign state_base = term_first ? CRC_INIT : state;

  always_comb begin
    for (int i = 0; i < CRC_W; i++) begin
      state_advanced[i] = term_short ? ^(CRC_STATE_96[i] & state_base) : ^(STATE_WORD[i] & state_base);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CRC_INIT;
    end else if (term_valid) begin
      state <= state_advanced ^ term;
    end
  end

  assign crc = ~state;

`ifndef SYNTHESIS
  short_is_last :
  assert property (@(posedge clk) disable iff (!rst_n) valid && short_word |-> !first);
`endif

endmodule
