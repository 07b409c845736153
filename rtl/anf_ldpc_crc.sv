// CRC-32 over 256-bit beats

module anf_ldpc_crc
  import anf_ldpc_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         valid,
    input  logic         first,
    input  logic         short_beat,
    input  logic [255:0] data,
    output logic [ 31:0] crc
);

  localparam int unsigned DATA_W = 256;
  localparam int unsigned SHORT_W = 96;
  localparam int unsigned TABLE_W = 1024;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  logic              in_valid;
  logic              in_first;
  logic              in_short;
  logic [DATA_W-1:0] in_data;
  logic              term_valid;
  logic              term_first;
  logic              term_short;
  logic [      31:0] term;
  logic [      31:0] term_next;
  logic [      31:0] state;
  logic [      31:0] state_base;
  logic [      31:0] state_advanced;

  // Register the beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid   <= 1'b0;
      term_valid <= 1'b0;
    end else begin
      in_valid   <= valid;
      term_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_first   <= first;
    in_short   <= short_beat;
    in_data    <= data;
    term_first <= in_first;
    term_short <= in_short;
    term       <= term_next;
  end

  // Fold the data bits, a short beat sits at the top of the table
  always_comb begin
    for (int i = 0; i < 32; i++) begin
      logic [ DATA_W-1:0] full_row;
      logic [SHORT_W-1:0] short_row;
      full_row = CRC_DATA_1024[i][TABLE_W-1-:DATA_W];
      short_row = CRC_DATA_1024[i][TABLE_W-1-:SHORT_W];
      term_next[i] = in_short ? ^(short_row & in_data[SHORT_W-1:0]) : ^(full_row & in_data);
    end
  end

  // Advance the state over the beat
  assign state_base = term_first ? CRC_INIT : state;

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      state_advanced[i] = term_short ? ^(CRC_STATE_96[i] & state_base) : ^(CRC_STATE_256[i] & state_base);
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
  assert property (@(posedge clk) disable iff (!rst_n) valid && short_beat |-> !first);
`endif

endmodule
