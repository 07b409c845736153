// Register event counters and error log

module anf_regs_events
  import anf_pkg::*;
#(
    parameter int unsigned CYCLE_W = 48
) (
    input logic clk,
    input logic rst_n,
    input logic [APB_ADDR_W-3:0] word,
    input logic write_fire,
    input logic pop_bit,
    input logic overflow_clear_bit,
    input logic [CYCLE_W-1:0] cycle,
    input anf_events_t events,
    input logic level2_attempt,
    input logic level2_success,
    input logic sweep_attempt,
    input logic sweep_success,
    input logic soft_attempt,
    input logic soft_success,
    input logic rebuild_attempt,
    input logic rebuild_success,
    output logic [$bits(anf_events_t)-1:0] event_bits,
    output logic fatal_q,
    output logic [31:0] event_word,
    output logic event_hit
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned EVENT_KINDS = $bits(anf_events_t);
  localparam int unsigned REBUILD_COUNTERS = 2;
  localparam int unsigned STEP_COUNTERS = 4;
  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1);

  localparam logic [APB_ADDR_W-1:0] ADDR_EVENT_COUNT = 16'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL2_ATTEMPTS = 16'h240;
  localparam logic [APB_ADDR_W-1:0] ADDR_LEVEL2_SUCCESSES = 16'h244;
  localparam logic [APB_ADDR_W-1:0] ADDR_SWEEP_ATTEMPTS = 16'h248;
  localparam logic [APB_ADDR_W-1:0] ADDR_REBUILD_ATTEMPTS = 16'h258;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_STATUS = 16'h400;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_EVENTS = 16'h404;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_TIME_LO = 16'h408;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_TIME_HI = 16'h40C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOG_POP = 16'h410;

  typedef struct packed {
    logic [EVENT_KINDS-1:0] events;
    logic [CYCLE_W-1:0]     cycle;
  } log_entry_t;

  anf_events_t                        events_q;
  logic        [                31:0] event_count      [     EVENT_KINDS];
  logic                               level2_attempt_q;
  logic                               level2_success_q;
  logic        [                31:0] level2_attempts;
  logic        [                31:0] level2_successes;
  logic        [   STEP_COUNTERS-1:0] step_pulse_q;
  logic        [                31:0] step_count       [   STEP_COUNTERS];
  logic        [REBUILD_COUNTERS-1:0] rebuild_pulse_q;
  logic        [                31:0] rebuild_count    [REBUILD_COUNTERS];
  log_entry_t                         log_in;
  logic                               log_in_ready;
  logic                               log_valid;
  log_entry_t                         log_head;
  logic        [     LOG_COUNT_W-1:0] log_count;
  logic                               log_pop;
  logic                               log_overflow;

  function automatic logic at(logic [WORD_W-1:0] current, logic [APB_ADDR_W-1:0] address);
    return {current, 2'b00} == address;
  endfunction

  // Select read data
  always_comb begin
    event_word = '0;
    event_hit  = 1'b0;

    for (int index = 0; index < EVENT_KINDS; index++) begin
      if (at(word, ADDR_EVENT_COUNT + APB_ADDR_W'(4 * index))) begin
        event_word = event_count[index];
        event_hit  = 1'b1;
      end
    end

    if (at(word, ADDR_LEVEL2_ATTEMPTS)) begin
      event_word = level2_attempts;
      event_hit  = 1'b1;
    end
    if (at(word, ADDR_LEVEL2_SUCCESSES)) begin
      event_word = level2_successes;
      event_hit  = 1'b1;
    end
    for (int index = 0; index < STEP_COUNTERS; index++) begin
      if (at(word, ADDR_SWEEP_ATTEMPTS + APB_ADDR_W'(4 * index))) begin
        event_word = step_count[index];
        event_hit  = 1'b1;
      end
    end
    for (int index = 0; index < REBUILD_COUNTERS; index++) begin
      if (at(word, ADDR_REBUILD_ATTEMPTS + APB_ADDR_W'(4 * index))) begin
        event_word = rebuild_count[index];
        event_hit  = 1'b1;
      end
    end
    if (at(word, ADDR_LOG_STATUS)) begin
      event_word = {23'b0, log_overflow, 2'b0, log_count};
      event_hit  = 1'b1;
    end
    if (at(word, ADDR_LOG_EVENTS)) begin
      event_word = log_valid ? 32'(log_head.events) : '0;
      event_hit  = 1'b1;
    end
    if (at(word, ADDR_LOG_TIME_LO)) begin
      event_word = log_valid ? log_head.cycle[31:0] : '0;
      event_hit  = 1'b1;
    end
    if (at(word, ADDR_LOG_TIME_HI)) begin
      event_word = log_valid ? 32'(log_head.cycle[CYCLE_W-1:32]) : '0;
      event_hit  = 1'b1;
    end
    if (at(word, ADDR_LOG_POP)) begin
      event_hit = 1'b1;
    end
  end

  // Hold the fatal flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fatal_q <= 1'b0;
    end else begin
      fatal_q <= fatal_q || events_q.map_fatal;
    end
  end

  // Count events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_q <= '0;
      for (int kind = 0; kind < EVENT_KINDS; kind++) begin
        event_count[kind] <= '0;
      end
    end else begin
      events_q <= events;
      for (int kind = 0; kind < EVENT_KINDS; kind++) begin
        if (write_fire && at(word, ADDR_EVENT_COUNT + APB_ADDR_W'(4 * kind))) begin
          event_count[kind] <= '0;
        end else if (event_bits[kind] && event_count[kind] != '1) begin
          event_count[kind] <= event_count[kind] + 1'b1;
        end
      end
    end
  end

  // Count level-2 decodes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level2_attempt_q <= 1'b0;
      level2_success_q <= 1'b0;
      level2_attempts  <= '0;
      level2_successes <= '0;
    end else begin
      level2_attempt_q <= level2_attempt;
      level2_success_q <= level2_success;
      if (write_fire && at(word, ADDR_LEVEL2_ATTEMPTS)) begin
        level2_attempts <= '0;
      end else if (level2_attempt_q && level2_attempts != '1) begin
        level2_attempts <= level2_attempts + 1'b1;
      end
      if (write_fire && at(word, ADDR_LEVEL2_SUCCESSES)) begin
        level2_successes <= '0;
      end else if (level2_success_q && level2_successes != '1) begin
        level2_successes <= level2_successes + 1'b1;
      end
    end
  end

  // Count sweeps and soft re-reads, attempts and successes in address order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_pulse_q <= '0;
      for (int index = 0; index < STEP_COUNTERS; index++) begin
        step_count[index] <= '0;
      end
    end else begin
      step_pulse_q <= {soft_success, soft_attempt, sweep_success, sweep_attempt};
      for (int index = 0; index < STEP_COUNTERS; index++) begin
        if (write_fire && at(word, ADDR_SWEEP_ATTEMPTS + APB_ADDR_W'(4 * index))) begin
          step_count[index] <= '0;
        end else if (step_pulse_q[index] && step_count[index] != '1) begin
          step_count[index] <= step_count[index] + 1'b1;
        end
      end
    end
  end

  // Count rebuilds, attempts then successes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_pulse_q <= '0;
      for (int index = 0; index < REBUILD_COUNTERS; index++) begin
        rebuild_count[index] <= '0;
      end
    end else begin
      rebuild_pulse_q <= {rebuild_success, rebuild_attempt};
      for (int index = 0; index < REBUILD_COUNTERS; index++) begin
        if (write_fire && at(word, ADDR_REBUILD_ATTEMPTS + APB_ADDR_W'(4 * index))) begin
          rebuild_count[index] <= '0;
        end else if (rebuild_pulse_q[index] && rebuild_count[index] != '1) begin
          rebuild_count[index] <= rebuild_count[index] + 1'b1;
        end
      end
    end
  end

  // The map holds its fatal flag until reset, so it counts once, as it rises
  assign event_bits = events_q & ~anf_events_t'{map_fatal: fatal_q, default: 1'b0};

  // Log events
  assign log_pop = write_fire && at(word, ADDR_LOG_POP) && pop_bit;
  assign log_in = '{events: event_bits, cycle: cycle};

  anf_fifo #(
      .T(log_entry_t),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(|event_bits),
      .in_ready(log_in_ready),
      .in_data(log_in),
      .out_valid(log_valid),
      .out_ready(log_pop),
      .out_data(log_head),
      .count(log_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_overflow <= 1'b0;
    end else if (|event_bits && !log_in_ready) begin
      log_overflow <= 1'b1;
    end else if (write_fire && at(word, ADDR_LOG_STATUS) && overflow_clear_bit) begin
      log_overflow <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  log_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= LOG_COUNT_W'(LOG_DEPTH));
`endif

endmodule
