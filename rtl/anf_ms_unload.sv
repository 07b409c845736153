// Min-sum decision unload

module anf_ms_unload
  import anf_pkg::*;
  import anf_ms_pkg::*;
#(
    parameter int unsigned Z = 128
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic converged,
    input logic [4:0] iterations,

    // Posterior and hard-read banks
    output logic                                 read,
    output logic [          5:0]                 read_addr,
    input  logic [          1:0][Z*MS_APP_W-1:0] app_data,
    input  logic [MS_BEAT_W-1:0]                 hard_data,

    output logic        busy,
    output logic        done,
    output logic        out_valid,
    input  logic        out_ready,
    output anf_ms_out_t out_data
);

  localparam int unsigned W = MS_APP_W;
  localparam int unsigned BEATS = MS_IN_BEATS;
  localparam int unsigned OUT_BEATS = MS_OUT_BEATS;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned GROUPS = MS_BEAT_W / 16;
  localparam int unsigned CREDIT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic       output_beat;
    logic       last;
    logic [5:0] beat;
  } token_t;

  // Read order: the parity beats first, so that the error count is complete
  // when the last information beat leaves
  logic                             running;
  logic        [          5:0]      step;
  logic        [          5:0]      beat;
  logic                             output_beat;
  logic        [ CREDIT_W-1:0]      credits;
  logic                             issue;
  logic                             pop;

  // Stage 1: banks returned
  logic                             u1_valid;
  token_t                           u1_token;

  // Stage 2: decisions and differences
  logic                             u2_valid;
  logic                             u2_output_beat;
  logic                             u2_last;
  logic        [MS_BEAT_W-1:0]      u2_data;
  logic        [MS_BEAT_W-1:0]      u2_diff;

  // Stage 3: partial counts
  logic                             u3_valid;
  logic                             u3_output_beat;
  logic                             u3_last;
  logic        [MS_BEAT_W-1:0]      u3_data;
  logic        [   GROUPS-1:0][4:0] u3_count;

  // Stage 4: running total
  logic        [ ERRCNT_W-1:0]      total;
  logic        [ ERRCNT_W-1:0]      total_next;
  logic        [          8:0]      beat_count;

  logic                             push;
  logic                             fifo_ready;
  anf_ms_out_t                      push_data;
  logic        [MS_BEAT_W-1:0]      decisions;

  assign beat        = (step < 6'(BEATS - OUT_BEATS)) ? step + 6'(OUT_BEATS) : step - 6'(BEATS - OUT_BEATS);
  assign output_beat = beat < 6'(OUT_BEATS);
  assign issue = running && (!output_beat || credits != '0);
  assign read = issue;
  assign read_addr = beat;
  assign busy = running || u1_valid || u2_valid || u3_valid;
  assign pop = out_valid && out_ready;

  // Walk the beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      step    <= '0;
      credits <= CREDIT_W'(DEPTH);
    end else begin
      if (start) begin
        running <= 1'b1;
        step    <= '0;
      end else if (issue) begin
        step <= step + 6'd1;
        if (step == 6'(BEATS - 1)) begin
          running <= 1'b0;
        end
      end
      credits <= credits - CREDIT_W'(issue && output_beat) + CREDIT_W'(pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid <= 1'b0;
      u2_valid <= 1'b0;
      u3_valid <= 1'b0;
    end else begin
      u1_valid <= issue;
      u2_valid <= u1_valid;
      u3_valid <= u2_valid;
    end
  end

  // Decisions are the posterior signs
  for (genvar i = 0; i < Z; i++) begin : g_decide
    assign decisions[i]   = app_data[0][i*W+W-1];
    assign decisions[Z+i] = app_data[1][i*W+W-1];
  end

  always_ff @(posedge clk) begin
    u1_token <= '{output_beat: output_beat, last: beat == 6'(OUT_BEATS - 1), beat: beat};
    u2_output_beat <= u1_token.output_beat;
    u2_last <= u1_token.last;
    u3_output_beat <= u2_output_beat;
    u3_last <= u2_last;
    u2_diff <= decisions ^ hard_data;
    u2_data <= decisions;
    if (u1_token.beat == 6'(OUT_BEATS - 1)) begin
      u2_data[MS_BEAT_W-1:Z] <= '0;
    end
    u3_data <= u2_data;
    for (int g = 0; g < GROUPS; g++) begin
      logic [4:0] count;
      count = '0;
      for (int b = 0; b < 16; b++) begin
        count = count + 5'(u2_diff[g*16+b]);
      end
      u3_count[g] <= count;
    end
  end

  // Count differences from the hard read
  always_comb begin
    beat_count = '0;
    for (int g = 0; g < GROUPS; g++) begin
      beat_count = beat_count + 9'(u3_count[g]);
    end
    total_next = total + ERRCNT_W'(beat_count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total <= '0;
    end else if (start) begin
      total <= '0;
    end else if (u3_valid) begin
      total <= total_next;
    end
  end

  assign push = u3_valid && u3_output_beat;
  assign done = push && u3_last;
  assign push_data = '{
          data: u3_data,
          last: u3_last,
          converged: u3_last && converged,
          iterations: u3_last ? iterations : '0,
          errors: u3_last ? total_next : '0
      };

  anf_fifo #(
      .T    (anf_ms_out_t),
      .DEPTH(DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_ready),
      .in_data  (push_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    ()
  );

`ifndef SYNTHESIS
  // Credits keep the output FIFO from overflowing
  push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready);
  hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  hold_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ));
`endif

endmodule
