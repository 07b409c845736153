// Read-level sweep histogram and valley

module anf_recov_sweep
  import anf_pkg::*;
  import anf_recov_pkg::*;
#(
    parameter int unsigned CONTEXTS = 8
) (
    input logic clk,
    input logic rst_n,

    // Hard rows of the sweep reads
    input logic                 row_valid,
    input logic [  RECOV_W-1:0] row_context,
    input logic [          3:0] row_index,
    input logic [   STEP_W-1:0] row_step,
    input logic                 row_final,
    input logic [RAW_ROW_W-1:0] row_data,

    // Calibrated step of a finished sweep
    output logic               valley_valid,
    output logic [RECOV_W-1:0] valley_context,
    output logic [ STEP_W-1:0] valley_step
);

  localparam int unsigned CONTEXT_W = (CONTEXTS <= 1) ? 1 : $clog2(CONTEXTS);
  localparam int unsigned RAM_DEPTH = CONTEXTS * 16;
  localparam int unsigned GROUP_W = 32;
  localparam int unsigned GROUPS = RAW_ROW_W / GROUP_W;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_W + 1);
  localparam int unsigned PARTIALS = 4;
  localparam int unsigned PER_PARTIAL = GROUPS / PARTIALS;
  localparam int unsigned PARTIAL_W = $clog2(PER_PARTIAL * GROUP_W + 1);
  localparam int unsigned ROW_COUNT_W = $clog2(RAW_ROW_W + 1);
  localparam int unsigned FILTER_W = SWEEP_BIN_W + 2;

  typedef struct packed {
    logic [RECOV_W-1:0] context_id;
    logic [STEP_W-1:0]  step;
    logic               first;
    logic               last;
    logic               final_read;
  } tag_t;

  typedef struct packed {
    logic [RECOV_W-1:0] context_id;
    logic [STEP_W-1:0]  bin_count;
  } scan_t;

  // Difference and popcount pipeline
  logic                                              s0_valid;
  tag_t                                              s0_tag;
  logic  [         RAW_ROW_W-1:0]                    s0_data;
  logic  [         CONTEXT_W+3:0]                    s0_addr;
  logic  [         RAW_ROW_W-1:0]                    previous;
  logic                                              s1_valid;
  tag_t                                              s1_tag;
  logic  [         RAW_ROW_W-1:0]                    s1_diff;
  logic                                              s2_valid;
  tag_t                                              s2_tag;
  logic  [            GROUPS-1:0][GROUP_COUNT_W-1:0] s2_groups;
  logic                                              s3_valid;
  tag_t                                              s3_tag;
  logic  [          PARTIALS-1:0][    PARTIAL_W-1:0] s3_partials;
  logic                                              s4_valid;
  tag_t                                              s4_tag;
  logic  [       ROW_COUNT_W-1:0]                    s4_count;
  logic  [       SWEEP_BIN_W-1:0]                    accumulated;
  logic  [       SWEEP_BIN_W-1:0]                    read_total;

  // Histograms and valley search
  logic  [       SWEEP_BIN_W-1:0]                    histogram     [CONTEXTS][SWEEP_BINS];
  logic                                              scan_push;
  logic                                              scan_valid;
  logic                                              scan_pop;
  scan_t                                             scan_head;
  logic  [$clog2(CONTEXTS+1)-1:0]                    scans_waiting;
  logic                                              scanning;
  logic  [            STEP_W-1:0]                    scan_index;
  logic  [           RECOV_W-1:0]                    scan_context;
  logic  [            STEP_W-1:0]                    scan_count;
  logic  [            STEP_W-1:0]                    left_index;
  logic  [            STEP_W-1:0]                    right_index;
  logic                                              a_valid;
  logic                                              a_last;
  logic  [            STEP_W-1:0]                    a_index;
  logic  [       SWEEP_BIN_W-1:0]                    a_left;
  logic  [       SWEEP_BIN_W-1:0]                    a_middle;
  logic  [       SWEEP_BIN_W-1:0]                    a_right;
  logic                                              b_valid;
  logic                                              b_last;
  logic  [            STEP_W-1:0]                    b_index;
  logic  [          FILTER_W-1:0]                    b_filtered;
  logic  [          FILTER_W-1:0]                    best;
  logic  [            STEP_W-1:0]                    best_index;
  logic                                              lower;
  logic  [            STEP_W-1:0]                    winner;

  // Read the previous read's row while this one arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= row_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid) begin
      s0_tag <= '{
          context_id: row_context,
          step: row_step,
          first: row_index == 4'd0,
          last: row_index == 4'(RAW_ROWS - 1),
          final_read: row_final
      };
      s0_data <= row_data;
      s0_addr <= {row_context[CONTEXT_W-1:0], row_index};
    end
  end

  anf_ram_1r1w #(
      .WIDTH(RAW_ROW_W),
      .DEPTH(RAM_DEPTH)
  ) last_read (
      .clk       (clk),
      .write     (s0_valid),
      .write_addr(s0_addr),
      .write_data(s0_data),
      .read      (row_valid),
      .read_addr ({row_context[CONTEXT_W-1:0], row_index}),
      .read_data (previous)
  );

  // Mark the bits that changed since the previous step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_tag  <= s0_tag;
      s1_diff <= (s0_tag.step == '0) ? '0 : s0_data ^ previous;
    end
  end

  // Count the changed bits in three stages
  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_tag <= s1_tag;
      for (int group = 0; group < GROUPS; group++) begin
        s2_groups[group] <= GROUP_COUNT_W'($countones(s1_diff[group*GROUP_W+:GROUP_W]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_tag <= s2_tag;
      for (int part = 0; part < PARTIALS; part++) begin
        logic [PARTIAL_W-1:0] sum;
        sum = '0;
        for (int group = 0; group < PER_PARTIAL; group++) begin
          sum = sum + PARTIAL_W'(s2_groups[part*PER_PARTIAL+group]);
        end
        s3_partials[part] <= sum;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_tag <= s3_tag;
      s4_count <= ROW_COUNT_W'(s3_partials[0]) + ROW_COUNT_W'(s3_partials[1])
          + ROW_COUNT_W'(s3_partials[2]) + ROW_COUNT_W'(s3_partials[3]);
    end
  end

  // Sum the nine rows of a read into its bin
  assign read_total = (s4_tag.first ? '0 : accumulated) + SWEEP_BIN_W'(s4_count);

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      accumulated <= read_total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int context_index = 0; context_index < CONTEXTS; context_index++) begin
        for (int bin = 0; bin < SWEEP_BINS; bin++) begin
          histogram[context_index][bin] <= '0;
        end
      end
    end else if (s4_valid && s4_tag.last && s4_tag.step != '0) begin
      histogram[s4_tag.context_id[CONTEXT_W-1:0]][s4_tag.step-1'b1] <= read_total;
    end
  end

  // Queue finished sweeps for the valley search
  assign scan_push = s4_valid && s4_tag.last && s4_tag.final_read;

  anf_fifo #(
      .T(scan_t),
      .DEPTH(CONTEXTS)
  ) u_scans (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(scan_push),
      .in_ready(),
      .in_data('{context_id: s4_tag.context_id, bin_count: s4_tag.step}),
      .out_valid(scan_valid),
      .out_ready(scan_pop),
      .out_data(scan_head),
      .count(scans_waiting)
  );

  // Walk the bins of one sweep, a bin per cycle
  assign scan_pop = scan_valid && !scanning && !a_valid && !b_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scanning     <= 1'b0;
      scan_index   <= '0;
      scan_context <= '0;
      scan_count   <= '0;
    end else begin
      if (scan_pop) begin
        scanning     <= scan_head.bin_count != '0;
        scan_index   <= '0;
        scan_context <= scan_head.context_id;
        scan_count   <= scan_head.bin_count;
      end else if (scanning) begin
        scan_index <= scan_index + 1'b1;
        if (scan_index == scan_count - 1'b1) begin
          scanning <= 1'b0;
        end
      end
    end
  end

  // Take the bin and its neighbours, repeating the edge bins
  assign left_index  = (scan_index == '0) ? '0 : scan_index - 1'b1;
  assign right_index = (scan_index == scan_count - 1'b1) ? scan_index : scan_index + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      a_valid <= scanning;
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scanning) begin
      a_last   <= scan_index == scan_count - 1'b1;
      a_index  <= scan_index;
      a_left   <= histogram[scan_context[CONTEXT_W-1:0]][left_index];
      a_middle <= histogram[scan_context[CONTEXT_W-1:0]][scan_index];
      a_right  <= histogram[scan_context[CONTEXT_W-1:0]][right_index];
    end
    if (a_valid) begin
      b_last     <= a_last;
      b_index    <= a_index;
      b_filtered <= FILTER_W'(a_left) + {1'b0, a_middle, 1'b0} + FILTER_W'(a_right);
    end
  end

  // Keep the lowest filtered bin, the first one on ties
  assign lower  = b_index == '0 || b_filtered < best;
  assign winner = lower ? b_index : best_index;

  always_ff @(posedge clk) begin
    if (b_valid && lower) begin
      best       <= b_filtered;
      best_index <= b_index;
    end
  end

  // Step above the valley bin, or step 0 for a one-step sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valley_valid   <= 1'b0;
      valley_context <= '0;
      valley_step    <= '0;
    end else begin
      valley_valid <= (scan_pop && scan_head.bin_count == '0) || (b_valid && b_last);
      if (scan_pop && scan_head.bin_count == '0) begin
        valley_context <= scan_head.context_id;
        valley_step    <= '0;
      end else if (b_valid && b_last) begin
        valley_context <= scan_context;
        valley_step    <= winner + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  scan_room :
  assert property (@(posedge clk) disable iff (!rst_n) scan_push |-> 32'(scans_waiting) != CONTEXTS);
  rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> row_index < 4'(RAW_ROWS));
`endif

endmodule
