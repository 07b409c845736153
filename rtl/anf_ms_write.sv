// Min-sum write pass

module anf_ms_write
  import anf_ms_pkg::*;
#(
    parameter int unsigned Z = 128
) (
    input logic clk,
    input logic rst_n,
    input logic kill,

    // Check state of the pass to write back
    input logic                        start,
    input logic [  2:0]                start_layer,
    input logic [  4:0]                start_iteration,
    input logic                        start_satisfied,
    input logic [Z-1:0][ MS_MAG_W-1:0] mag1,
    input logic [Z-1:0][ MS_MAG_W-1:0] mag2,
    input logic [Z-1:0][MS_EDGE_W-1:0] index,
    input logic [Z-1:0]                parity,

    // Variable-to-check values of the read pass
    output logic                        buffer_read,
    output logic [                 4:0] buffer_addr,
    input  logic [2*Z*(MS_APP_W+1)-1:0] buffer_data,

    // New message signs
    output logic           sign_write,
    output logic [    7:0] sign_addr,
    output logic [2*Z-1:0] sign_data,

    // New posteriors, one column per bank
    output logic [1:0]                 app_write,
    output logic [1:0][           5:0] app_addr,
    output logic [1:0][Z*MS_APP_W-1:0] app_data,

    // End of the pass
    output logic       busy,
    output logic       done_valid,
    output logic [4:0] done_iteration,
    output logic       done_satisfied,
    output logic       done_flipped
);

  localparam int unsigned W = MS_APP_W;
  localparam int unsigned MW = MS_MAG_W;
  localparam int unsigned EW = MS_EDGE_W;
  localparam logic signed [W:0] APP_HIGH = (W + 1)'(MS_APP_MAX);
  localparam logic signed [W:0] APP_LOW = -(W + 1)'(MS_APP_MAX);

  typedef struct packed {
    logic       last;
    logic [2:0] layer;
    logic [4:0] pair;
  } token_t;

  // Back to column order: out[j] = x[(j - s) mod Z]
  function automatic logic [Z*W-1:0] rotate_up(logic [Z*W-1:0] x, logic [6:0] shift);
    logic [Z*W-1:0] y;
    y = x;
    for (int k = 0; k < 7; k++) begin
      if (shift[k]) begin
        y = (y << ((1 << k) * W)) | (y >> ((Z - (1 << k)) * W));
      end
    end
    return y;
  endfunction

  // Schedule table lookups
  function automatic int pass_column(logic [2:0] layer, logic [4:0] pair, int slot);
    int column;
    column = -1;
    if (32'(layer) < MS_LAYERS) begin
      column = slot == 0 ? MS_EVEN_COLUMN[layer][pair] : MS_ODD_COLUMN[layer][pair];
    end
    return column;
  endfunction

  function automatic int pass_shift(logic [2:0] layer, logic [4:0] pair, int slot);
    int shift;
    shift = 0;
    if (32'(layer) < MS_LAYERS) begin
      shift = slot == 0 ? MS_EVEN_SHIFT[layer][pair] : MS_ODD_SHIFT[layer][pair];
    end
    return shift;
  endfunction

  function automatic logic [5:0] pass_pairs(logic [2:0] layer);
    logic [5:0] pairs;
    pairs = '0;
    for (int l = 0; l < MS_LAYERS; l++) begin
      if (layer == 3'(l)) begin
        pairs = 6'(MS_LAYER_PAIRS[l]);
      end
    end
    return pairs;
  endfunction

  // Sequencer
  logic                         running;
  logic                         issue;
  logic   [2:0]                 layer;
  logic   [4:0]                 pair;
  logic   [2:0]                 issue_layer;
  logic   [4:0]                 issue_pair;
  logic   [4:0]                 iteration;
  logic                         satisfied;
  logic                         last_pair;

  // Stage 1: buffer read returned
  logic                         w1_valid;
  token_t                       w1_token;

  // Stage 2: new posteriors in row order
  logic                         w2_valid;
  token_t                       w2_token;
  logic   [1:0]                 w2_slots;
  logic   [1:0][    5:0]        w2_column;
  logic   [1:0][    6:0]        w2_shift;
  logic   [1:0][  Z-1:0][W-1:0] w2_app;
  logic   [1:0][  Z-1:0]        w2_sign;
  logic   [1:0][  Z-1:0]        w2_flip;

  // Stage 3: rotated, written
  logic                         w3_valid;
  logic                         w3_last;
  logic   [4:0]                 w3_pair;
  logic   [1:0]                 w3_slots;
  logic   [1:0][    5:0]        w3_column;
  logic   [1:0][Z*W-1:0]        w3_app;
  logic                         w3_flip;
  logic                         pass_flip;

  logic   [1:0][  Z-1:0][W-1:0] w2_app_next;
  logic   [1:0][  Z-1:0]        w2_sign_next;
  logic   [1:0][  Z-1:0]        w2_flip_next;

  // The first pair is read in the start cycle
  assign issue       = start || running;
  assign issue_layer = start ? start_layer : layer;
  assign issue_pair  = start ? '0 : pair;
  assign last_pair   = 6'(issue_pair) == pass_pairs(issue_layer) - 6'd1;
  assign buffer_read = issue;
  assign buffer_addr = issue_pair;
  assign busy        = issue || w1_valid || w2_valid || w3_valid;

  // Walk the pairs of the layer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      layer   <= '0;
      pair    <= '0;
    end else if (kill) begin
      running <= 1'b0;
    end else if (issue) begin
      running <= !last_pair;
      layer   <= issue_layer;
      pair    <= issue_pair + 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      iteration <= start_iteration;
      satisfied <= start_satisfied;
    end
  end

  // New messages and posteriors of every row and slot
  for (genvar s = 0; s < 2; s++) begin : g_slot
    for (genvar i = 0; i < Z; i++) begin : g_row
      logic        [EW-1:0] edge_index;
      logic signed [ W-1:0] q;
      logic                 old_hard;
      logic        [MW-1:0] magnitude;
      logic                 negative;
      logic signed [   W:0] sum;
      logic signed [ W-1:0] result;

      assign q = buffer_data[(s*Z+i)*(W+1)+:W];
      assign old_hard = buffer_data[(s*Z+i)*(W+1)+W];
      assign edge_index = {w1_token.pair, 1'(s)};

      always_comb begin
        magnitude = (edge_index == index[i]) ? mag2[i] : mag1[i];
        negative = q[W-1] ^ parity[i];
        sum = {q[W-1], q} + (negative ? -(W + 1)'(magnitude) : (W + 1)'(magnitude));
        if (sum > APP_HIGH) begin
          result = APP_HIGH[W-1:0];
        end else if (sum < APP_LOW) begin
          result = APP_LOW[W-1:0];
        end else begin
          result = sum[W-1:0];
        end
      end

      assign w2_app_next[s][i]  = result;
      assign w2_sign_next[s][i] = negative;
      assign w2_flip_next[s][i] = result[W-1] != old_hard;
    end
  end

  // Pipeline valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid   <= 1'b0;
      w2_valid   <= 1'b0;
      w3_valid   <= 1'b0;
      done_valid <= 1'b0;
    end else if (kill) begin
      w1_valid   <= 1'b0;
      w2_valid   <= 1'b0;
      w3_valid   <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      w1_valid   <= issue;
      w2_valid   <= w1_valid;
      w3_valid   <= w2_valid;
      done_valid <= w3_valid && w3_last;
    end
  end

  // Compute, rotate, write
  always_ff @(posedge clk) begin
    w1_token <= '{last: last_pair, layer: issue_layer, pair: issue_pair};
    w2_token <= w1_token;
    w3_last  <= w2_token.last;
    w3_pair  <= w2_token.pair;
    for (int s = 0; s < 2; s++) begin
      int column;
      column = pass_column(w1_token.layer, w1_token.pair, s);
      w2_slots[s]  <= column >= 0;
      w2_column[s] <= 6'(column >>> 1);
      w2_shift[s]  <= 7'(pass_shift(w1_token.layer, w1_token.pair, s));
      w2_app[s]    <= w2_app_next[s];
      w2_sign[s]   <= w2_sign_next[s];
      w2_flip[s]   <= column >= 0 ? w2_flip_next[s] : '0;
      w3_app[s]    <= rotate_up(w2_app[s], w2_shift[s]);
    end
    w3_slots  <= w2_slots;
    w3_column <= w2_column;
    w3_flip   <= |w2_flip;
  end

  // Flips of the whole pass
  always_ff @(posedge clk) begin
    if (w3_valid) begin
      pass_flip <= (w3_pair == '0 ? 1'b0 : pass_flip) | w3_flip;
    end
  end

  always_ff @(posedge clk) begin
    if (w3_valid && w3_last) begin
      done_iteration <= iteration;
      done_satisfied <= satisfied;
      done_flipped   <= (w3_pair == '0 ? 1'b0 : pass_flip) | w3_flip;
    end
  end

  assign sign_write = w2_valid;
  assign sign_addr  = {w2_token.layer, w2_token.pair};
  assign sign_data  = w2_sign;

  for (genvar s = 0; s < 2; s++) begin : g_write
    assign app_write[s] = w3_valid && w3_slots[s];
    assign app_addr[s]  = w3_column[s];
    assign app_data[s]  = w3_app[s];
  end

`ifndef SYNTHESIS
  // A pass starts only after the one before has left the sequencer
  no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running);
`endif

endmodule
