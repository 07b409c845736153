// CRC-32 over 1,024-bit rows

module anf_bf_crc
  import anf_ldpc_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          valid,
    input  logic          first,
    input  logic          short_row,
    input  logic [1023:0] data,
    output logic [  31:0] crc
);

  localparam int unsigned ROW_W = 1024;
  localparam int unsigned SHORT_W = 96;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  logic        term_valid;
  logic        term_first;
  logic        term_short;
  logic [31:0] term;
  logic [31:0] term_next;
  logic [31:0] state;
  logic [31:0] state_base;
  logic [31:0] state_advanced;

  // Fold the data bits, a short row sits at the top of the table
  always_comb begin
    for (int i = 0; i < 32; i++) begin
      logic [SHORT_W-1:0] short_table;
      short_table  = CRC_DATA_1024[i][ROW_W-1-:SHORT_W];
      term_next[i] = short_row ? ^(short_table & data[SHORT_W-1:0]) : ^(CRC_DATA_1024[i] & data);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
    end else begin
      term_valid <= valid;
    end
  end

  always_ff @(posedge clk) begin
    term_first <= first;
    term_short <= short_row;
    term       <= term_next;
  end

  // Advance the state over the row
  assign state_base = term_first ? CRC_INIT : state;

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      state_advanced[i] = term_short ? ^(CRC_STATE_96[i] & state_base)
          : ^(CRC_STATE_1024[i] & state_base);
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
  assert property (@(posedge clk) disable iff (!rst_n) valid && short_row |-> !first);
`endif

endmodule
