// Channel gap and frame timers

module anf_chan_timer
  import anf_pkg::*;
  import anf_chan_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk,
    input logic rst_n,
    input anf_onfi_timing_t onfi,
    input logic gap_load,
    input anf_chan_gap_e gap_select,
    input logic raw_issue,
    output logic gap_clear,
    output logic ccs_clear,
    output logic frame_hit,
    output logic stream_open,
    output logic ccs_covers_rr
);

  localparam logic [FRAME_W-1:0] FRAME_LAST = FRAME_W'(FRAME_CYCLES - 1);
  // Compare one cycle early because the PHY word is registered
  localparam logic [FRAME_W-1:0] PHASE = FRAME_W'((FRAME_PHASE * CHANNEL + FRAME_CYCLES - 1)
      % FRAME_CYCLES);
  // Column change words (06h, five addresses, E0h) between two streamed data
  // outs, and the cycles the sequencer adds after each gap
  localparam int unsigned STREAM_WORDS = 7;
  localparam int unsigned STREAM_SLACK = 4;

  // Longest gap the timing registers can ask for (T_WB + 8 * T_FEAT at 255).
  // The bus stays quiet this long after reset, because a word sent just before
  // the reset may still be inside its gap at the die.
  localparam logic [GAP_W-1:0] RESET_QUIET = GAP_W'(255 + (255 << FEAT_UNIT_SHIFT));

  logic [    GAP_W-1:0]            gap_count;
  logic [    GAP_W-1:0]            ccs_count;
  logic [    GAP_W-1:0]            feat_cycles;
  logic [GAP_KINDS-1:0][GAP_W-1:0] gap_value;
  logic [  FRAME_W-1:0]            frame;
  logic [    GAP_W-1:0]            dout_age;
  logic [    GAP_W-1:0]            stream_window;

  assign gap_clear = gap_count == '0;
  assign ccs_clear = ccs_count == '0;
  assign frame_hit = frame == PHASE;

  // A stream ends when the next codeword is later than a queued data out's own words and gaps
  assign stream_open = dout_age <= stream_window;

  // Register gap lengths from the timing policy, t_feat in units of 8 cycles
  assign feat_cycles = GAP_W'(onfi.t_feat) << FEAT_UNIT_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_value     <= '0;
      stream_window <= '0;
      ccs_covers_rr <= 1'b0;
    end else begin
      gap_value[GAP_NONE] <= '0;
      gap_value[GAP_WB] <= GAP_W'(onfi.t_wb);
      gap_value[GAP_WHR] <= GAP_W'(onfi.t_whr);
      gap_value[GAP_ADL] <= GAP_W'(onfi.t_adl);
      gap_value[GAP_CCS] <= (onfi.t_ccs > onfi.t_rr) ? GAP_W'(onfi.t_ccs) : GAP_W'(onfi.t_rr);
      gap_value[GAP_RHW] <= GAP_W'(onfi.t_rhw);
      gap_value[GAP_FEAT] <= feat_cycles;
      gap_value[GAP_GET_FEAT] <= feat_cycles + GAP_W'(onfi.t_whr);
      gap_value[GAP_DBSY] <= GAP_W'(onfi.t_wb) + feat_cycles;
      stream_window <= GAP_W'(onfi.t_rhw) + GAP_W'(onfi.t_ccs) + GAP_W'(STREAM_WORDS + STREAM_SLACK);
      ccs_covers_rr <= onfi.t_ccs >= onfi.t_rr;
    end
  end

  // Count gaps and the data-out frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_count <= RESET_QUIET;
      frame     <= '0;
    end else begin
      if (gap_load) begin
        gap_count <= gap_value[gap_select];
      end else if (!gap_clear) begin
        gap_count <= gap_count - 1'b1;
      end
      frame <= (frame == FRAME_LAST) ? '0 : frame + 1'b1;
    end
  end

  // Hold T_CCS apart, because another die's short command can reload the gap
  // counter between a column change and its first data-out word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ccs_count <= '0;
    end else if (gap_load && gap_select == GAP_CCS) begin
      ccs_count <= gap_value[GAP_CCS];
    end else if (!ccs_clear) begin
      ccs_count <= ccs_count - 1'b1;
    end
  end

  // Count cycles since the last data-out word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dout_age <= '1;
    end else if (raw_issue) begin
      dout_age <= GAP_W'(1);
    end else if (dout_age != '1) begin
      dout_age <= dout_age + 1'b1;
    end
  end

endmodule
