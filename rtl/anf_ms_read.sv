// Min-sum read pass

module anf_ms_read
  import anf_ms_pkg::*;
#(
    parameter int unsigned Z = 128
) (
    input logic clk,
    input logic rst_n,
    input logic kill,
    input logic [2:0] offset,

    // Pair read in the cycle before
    input logic                                                read_valid,
    input logic                                                read_last,
    input logic [                         2:0]                 read_layer,
    input logic [                         4:0]                 read_pair,
    input logic [                         4:0]                 read_iteration,
    input logic                                                read_first_iteration,
    input logic                                                read_confirm,
    input logic [                         1:0]                 read_slots,
    input logic [                         1:0][           6:0] read_shift,
    input logic [                         1:0][Z*MS_APP_W-1:0] app_data,
    input logic [                     2*Z-1:0]                 sign_data,
    input logic [Z*(2*MS_MAG_W+MS_EDGE_W)-1:0]                 state_data,

    // Variable-to-check values for the write pass
    output logic                        buffer_write,
    output logic [                 4:0] buffer_addr,
    output logic [2*Z*(MS_APP_W+1)-1:0] buffer_data,

    // Check state at the end of a pass
    output logic                                               done_valid,
    output logic [                         2:0]                done_layer,
    output logic [                         4:0]                done_iteration,
    output logic                                               done_confirm,
    output logic                                               done_satisfied,
    output logic [                       Z-1:0][ MS_MAG_W-1:0] done_mag1,
    output logic [                       Z-1:0][ MS_MAG_W-1:0] done_mag2,
    output logic [                       Z-1:0][MS_EDGE_W-1:0] done_index,
    output logic [                       Z-1:0]                done_parity,
    output logic                                               state_write,
    output logic [                         2:0]                state_addr,
    output logic [Z*(2*MS_MAG_W+MS_EDGE_W)-1:0]                state_write_data
);

  localparam int unsigned W = MS_APP_W;
  localparam int unsigned MW = MS_MAG_W;
  localparam int unsigned EW = MS_EDGE_W;
  localparam int unsigned SW = 2 * MW + EW;
  localparam logic [MW-1:0] MAG_LIMIT = '1;
  localparam logic signed [W:0] APP_HIGH = (W + 1)'(MS_APP_MAX);
  localparam logic signed [W:0] APP_LOW = -(W + 1)'(MS_APP_MAX);

  typedef struct packed {
    logic       last;
    logic       first_pair;
    logic [2:0] layer;
    logic [4:0] pair;
    logic [4:0] iteration;
    logic       confirm;
  } token_t;

  // Aligned to the check rows: out[i] = x[(i + s) mod Z]
  function automatic logic [Z*W-1:0] rotate_down(logic [Z*W-1:0] x, logic [6:0] shift);
    logic [Z*W-1:0] y;
    y = x;
    for (int k = 0; k < 7; k++) begin
      if (shift[k]) begin
        y = (y >> ((1 << k) * W)) | (y << ((Z - (1 << k)) * W));
      end
    end
    return y;
  endfunction

  // Stage 2: rotated posteriors and old message signs
  logic                           s2_valid;
  token_t                         s2_token;
  logic                           s2_first_iteration;
  logic   [  1:0]                 s2_slots;
  logic   [  1:0][ Z-1:0][ W-1:0] s2_app;
  logic   [  1:0][ Z-1:0]         s2_sign;

  // Stage 3: variable-to-check values
  logic                           s3_valid;
  token_t                         s3_token;
  logic   [  1:0][ Z-1:0][ W-1:0] s3_q;
  logic   [  1:0][ Z-1:0][MW-1:0] s3_mag;
  logic   [  1:0][ Z-1:0]         s3_negative;
  logic   [  1:0][ Z-1:0]         s3_hard;

  // Stage 4: pair sorted per row
  logic                           s4_valid;
  logic                           s4_last;
  logic                           s4_first_pair;
  logic   [  2:0]                 s4_layer;
  logic   [  4:0]                 s4_iteration;
  logic                           s4_confirm;
  logic   [Z-1:0][MW-1:0]         s4_low;
  logic   [Z-1:0][MW-1:0]         s4_high;
  logic   [Z-1:0][EW-1:0]         s4_edge;
  logic   [Z-1:0]                 s4_negative;
  logic   [Z-1:0]                 s4_hard;

  // Running minimum search
  logic   [Z-1:0][MW-1:0]         run_min1;
  logic   [Z-1:0][MW-1:0]         run_min2;
  logic   [Z-1:0][EW-1:0]         run_index;
  logic   [Z-1:0]                 run_parity;
  logic   [Z-1:0]                 run_check;

  // Stage 5: last pair merged
  logic                           s5_valid;
  logic   [  2:0]                 s5_layer;
  logic   [  4:0]                 s5_iteration;
  logic                           s5_confirm;

  token_t                         read_token;
  logic   [  1:0][ Z-1:0][ W-1:0] s3_q_next;
  logic   [  1:0][ Z-1:0][MW-1:0] s3_mag_next;
  logic   [  1:0][ Z-1:0]         s3_negative_next;
  logic   [  1:0][ Z-1:0]         s3_hard_next;

  assign read_token = '{
          last: read_last,
          first_pair: read_pair == '0,
          layer: read_layer,
          pair: read_pair,
          iteration: read_iteration,
          confirm: read_confirm
      };

  // Check input of every row and slot
  for (genvar s = 0; s < 2; s++) begin : g_slot
    for (genvar i = 0; i < Z; i++) begin : g_row
      logic        [EW-1:0] edge_index;
      logic        [MW-1:0] old_mag;
      logic signed [   W:0] old_message;
      logic signed [   W:0] difference;
      logic signed [ W-1:0] q;
      logic        [ W-1:0] magnitude;
      logic        [MW-1:0] state_mag1;
      logic        [MW-1:0] state_mag2;
      logic        [EW-1:0] state_index;

      assign state_mag1  = state_data[i*SW+:MW];
      assign state_mag2  = state_data[i*SW+MW+:MW];
      assign state_index = state_data[i*SW+2*MW+:EW];
      assign edge_index  = {s2_token.pair, 1'(s)};

      always_comb begin
        old_mag = (edge_index == state_index) ? state_mag2 : state_mag1;
        if (s2_first_iteration) begin
          old_mag = '0;
        end
        old_message = s2_sign[s][i] ? -(W + 1)'(old_mag) : (W + 1)'(old_mag);
        difference  = {s2_app[s][i][W-1], s2_app[s][i]} - old_message;
        if (difference > APP_HIGH) begin
          q = APP_HIGH[W-1:0];
        end else if (difference < APP_LOW) begin
          q = APP_LOW[W-1:0];
        end else begin
          q = difference[W-1:0];
        end
        magnitude = q[W-1] ? -q : q;
      end

      assign s3_q_next[s][i] = q;
      assign s3_negative_next[s][i] = s2_slots[s] && q[W-1];
      assign s3_hard_next[s][i] = s2_slots[s] && s2_app[s][i][W-1];
      assign s3_mag_next[s][i] = (!s2_slots[s] || magnitude > W'(MAG_LIMIT)) ? MAG_LIMIT
          : magnitude[MW-1:0];
    end
  end

  // Pipeline valid bits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid   <= 1'b0;
      s3_valid   <= 1'b0;
      s4_valid   <= 1'b0;
      s5_valid   <= 1'b0;
      done_valid <= 1'b0;
    end else if (kill) begin
      s2_valid   <= 1'b0;
      s3_valid   <= 1'b0;
      s4_valid   <= 1'b0;
      s5_valid   <= 1'b0;
      done_valid <= 1'b0;
    end else begin
      s2_valid   <= read_valid;
      s3_valid   <= s2_valid;
      s4_valid   <= s3_valid;
      s5_valid   <= s4_valid && s4_last;
      done_valid <= s5_valid;
    end
  end

  // Rotate, then form the check inputs
  always_ff @(posedge clk) begin
    s2_token           <= read_token;
    s2_first_iteration <= read_first_iteration;
    s2_slots           <= read_slots;
    s3_token           <= s2_token;
    s4_last            <= s3_token.last;
    s4_first_pair      <= s3_token.first_pair;
    s4_layer           <= s3_token.layer;
    s4_iteration       <= s3_token.iteration;
    s4_confirm         <= s3_token.confirm;
    if (s4_valid) begin
      s5_layer     <= s4_layer;
      s5_iteration <= s4_iteration;
      s5_confirm   <= s4_confirm;
    end
    for (int s = 0; s < 2; s++) begin
      s2_app[s] <= rotate_down(app_data[s], read_shift[s]);
    end
    s2_sign     <= sign_data;
    s3_q        <= s3_q_next;
    s3_mag      <= s3_mag_next;
    s3_negative <= s3_negative_next;
    s3_hard     <= s3_hard_next;
  end

  // Sort each pair
  always_ff @(posedge clk) begin
    for (int i = 0; i < Z; i++) begin
      if (s3_mag[1][i] < s3_mag[0][i]) begin
        s4_low[i]  <= s3_mag[1][i];
        s4_high[i] <= s3_mag[0][i];
        s4_edge[i] <= {s3_token.pair, 1'b1};
      end else begin
        s4_low[i]  <= s3_mag[0][i];
        s4_high[i] <= s3_mag[1][i];
        s4_edge[i] <= {s3_token.pair, 1'b0};
      end
      s4_negative[i] <= s3_negative[0][i] ^ s3_negative[1][i];
      s4_hard[i]     <= s3_hard[0][i] ^ s3_hard[1][i];
    end
  end

  // Merge into the running two minima
  always_ff @(posedge clk) begin
    if (s4_valid) begin
      for (int i = 0; i < Z; i++) begin
        logic [MW-1:0] min1;
        logic [MW-1:0] min2;
        logic [EW-1:0] index;
        logic          parity;
        logic          check;
        min1   = s4_first_pair ? MAG_LIMIT : run_min1[i];
        min2   = s4_first_pair ? MAG_LIMIT : run_min2[i];
        index  = s4_first_pair ? '0 : run_index[i];
        parity = s4_first_pair ? 1'b0 : run_parity[i];
        check  = s4_first_pair ? 1'b0 : run_check[i];
        if (s4_low[i] < min1) begin
          run_min1[i]  <= s4_low[i];
          run_min2[i]  <= (s4_high[i] < min1) ? s4_high[i] : min1;
          run_index[i] <= s4_edge[i];
        end else begin
          run_min1[i]  <= min1;
          run_min2[i]  <= (s4_low[i] < min2) ? s4_low[i] : min2;
          run_index[i] <= index;
        end
        run_parity[i] <= parity ^ s4_negative[i];
        run_check[i]  <= check ^ s4_hard[i];
      end
    end
  end

  // Apply the offset to the final minima
  always_ff @(posedge clk) begin
    if (s5_valid) begin
      done_layer     <= s5_layer;
      done_iteration <= s5_iteration;
      done_confirm   <= s5_confirm;
      done_satisfied <= ~|run_check;
      done_parity    <= run_parity;
      done_index     <= run_index;
      for (int i = 0; i < Z; i++) begin
        done_mag1[i] <= (run_min1[i] > MW'(offset)) ? run_min1[i] - MW'(offset) : '0;
        done_mag2[i] <= (run_min2[i] > MW'(offset)) ? run_min2[i] - MW'(offset) : '0;
      end
    end
  end

  // Store the new state of the layer
  assign state_write = done_valid && !done_confirm;
  assign state_addr  = done_layer;
  for (genvar i = 0; i < Z; i++) begin : g_state
    assign state_write_data[i*SW+:SW] = {done_index[i], done_mag2[i], done_mag1[i]};
  end

  // Keep values and old decisions for the write pass
  assign buffer_write = s3_valid;
  assign buffer_addr  = s3_token.pair;
  for (genvar s = 0; s < 2; s++) begin : g_buffer
    for (genvar i = 0; i < Z; i++) begin : g_row
      assign buffer_data[(s*Z+i)*(W+1)+:W+1] = {s3_hard[s][i], s3_q[s][i]};
    end
  end

`ifndef SYNTHESIS
  // The minima of a layer are complete before the next layer merges
  pass_order :
  assert property (@(posedge clk) disable iff (!rst_n) s5_valid |-> !(s4_valid && s4_first_pair));
`endif

endmodule
