// Channel receive path

module anf_chan_rx
  import anf_pkg::*;
  import anf_chan_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic raw_issue,
    input logic capture_issue,
    output logic credit_ok,
    input logic phy_rx_valid,
    input logic [PHY_W-1:0] phy_rx_data,
    output logic raw_valid,
    input logic raw_ready,
    output anf_raw_beat_t raw,
    output logic capture_valid,
    input logic capture_take,
    output logic [PHY_W-1:0] capture_data
);

  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(BEATS_PER_CW - 1);
  localparam logic [RX_COUNT_W-1:0] CREDITS = RX_COUNT_W'(RX_DEPTH);

  logic                           rx_valid;
  logic          [     PHY_W-1:0] rx_data;
  logic          [RX_COUNT_W-1:0] raw_expected;
  logic                           capture_expected;
  logic          [RX_COUNT_W-1:0] credit_used;
  logic          [    BEAT_W-1:0] beat;
  logic                           to_raw;
  logic                           push;
  logic                           push_ready;
  logic                           pop;
  logic          [RX_COUNT_W-1:0] fifo_count;
  anf_raw_beat_t                  push_beat;

  assign to_raw    = rx_valid && raw_expected != '0;
  assign push      = to_raw;
  assign pop       = raw_valid && raw_ready;
  assign credit_ok = credit_used < CREDITS;

  always_comb begin
    push_beat.data = rx_data;
    push_beat.last = beat == BEAT_LAST;
  end

  // Register the PHY receive word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
      rx_data  <= '0;
    end else begin
      rx_valid <= phy_rx_valid;
      if (phy_rx_valid) begin
        rx_data <= phy_rx_data;
      end
    end
  end

  // Route words and count credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_expected     <= '0;
      capture_expected <= 1'b0;
      credit_used      <= '0;
      beat             <= '0;
      capture_valid    <= 1'b0;
      capture_data     <= '0;
    end else begin
      raw_expected <= raw_expected + RX_COUNT_W'(raw_issue) - RX_COUNT_W'(to_raw);
      credit_used  <= credit_used + RX_COUNT_W'(raw_issue) - RX_COUNT_W'(pop);
      if (to_raw) begin
        beat <= (beat == BEAT_LAST) ? '0 : beat + 1'b1;
      end
      if (capture_issue) begin
        capture_expected <= 1'b1;
      end else if (rx_valid && !to_raw) begin
        capture_expected <= 1'b0;
      end
      if (rx_valid && !to_raw) begin
        capture_valid <= 1'b1;
        capture_data  <= rx_data;
      end else if (capture_take) begin
        capture_valid <= 1'b0;
      end
    end
  end

  // Buffer raw words for anf_bf
  anf_fifo #(
      .T(anf_raw_beat_t),
      .DEPTH(RX_DEPTH)
  ) u_raw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(push_ready),
      .in_data(push_beat),
      .out_valid(raw_valid),
      .out_ready(raw_ready),
      .out_data(raw),
      .count(fifo_count)
  );

`ifndef SYNTHESIS
  push_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);
  credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) credit_used <= CREDITS);
  fifo_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= credit_used);
  rx_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid |-> raw_expected != '0 || capture_expected);
  raw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_valid && !raw_ready |=> raw_valid && $stable(
      raw
  ));
`endif

endmodule
