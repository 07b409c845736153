// Bit-flipping decoder core

module anf_bf_dec
  import anf_pkg::*;
  import anf_ldpc_pkg::*;
#(
    parameter int unsigned TAG_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic [4:0] iteration_limit,

    // Load into the free bank
    output logic load_ready,
    input logic load_valid,
    input logic [3:0] load_group,
    input logic [LDPC_GROUP_BITS-1:0] load_data,
    input logic [TAG_W-1:0] load_tag,
    input logic syndrome_valid,
    input logic [LDPC_ROWS-1:0][LDPC_Z-1:0] load_syndrome,

    // Decode in progress
    input logic preempt,
    output logic decoding,
    output logic waiting,
    output logic [4:0] iteration,
    output logic [TAG_W-1:0] active_tag,

    // Finished codeword
    output logic finished,
    output logic converged,
    output logic [4:0] iterations,
    output logic [TAG_W-1:0] finished_tag,
    input logic unload_start,
    output logic unload_valid,
    output logic [3:0] unload_group,
    output logic [LDPC_GROUP_BITS-1:0] unload_data,
    output logic unload_done,
    output logic [ERRCNT_W-1:0] errors
);

  localparam int unsigned GROUP_COLUMNS = LDPC_GROUP_COLUMNS;
  localparam int unsigned GROUPS = LDPC_GROUPS;
  localparam int unsigned Z = LDPC_Z;
  localparam int unsigned ROWS = LDPC_ROWS;
  localparam int unsigned BANKS = 2;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned POP_W = 11;

  typedef enum logic [1:0] {
    CORE_IDLE,
    CORE_DECODE,
    CORE_FLUSH
  } core_state_e;

  typedef enum logic [2:0] {
    BANK_FREE,
    BANK_LOADING,
    BANK_READY,
    BANK_ACTIVE,
    BANK_DONE,
    BANK_UNLOADING
  } bank_state_e;

  typedef logic [ROWS-1:0][Z-1:0] syndrome_t;
  typedef logic [GROUP_COLUMNS-1:0][Z-1:0][COUNT_W-1:0] counts_t;

  // Banks
  bank_state_e [          BANKS-1:0]                      bank_state;
  logic        [          BANKS-1:0][          TAG_W-1:0] bank_tag;
  logic        [          BANKS-1:0]                      bank_converged;
  logic        [          BANKS-1:0][                4:0] bank_iterations;
  logic                                                   active_bank;
  logic                                                   ready_bank;
  logic                                                   fill_bank;
  logic                                                   older_done;
  logic                                                   finished_bank;
  logic                                                   unload_bank;
  logic                                                   any_ready;
  logic                                                   any_loading;
  logic                                                   any_free;
  logic        [          BANKS-1:0]                      bank_done;
  syndrome_t                                              spare_syndrome;

  // Core
  core_state_e                                            state;
  syndrome_t                                              syndrome;
  logic        [                3:0]                      group;
  logic        [                4:0]                      iteration_count;
  logic        [         GROUPS-1:0]                      group_select;
  logic        [         GROUPS-1:0]                      b_group_select;
  logic                                                   start;
  logic                                                   end_decode;
  logic                                                   end_failed;

  // Stage B: counts of the decision made one cycle earlier
  logic                                                   b_valid;
  logic        [                3:0]                      b_group;
  logic        [                3:0]                      b_iteration;
  counts_t                                                b_counts;

  // Stage C: flips on their way into the syndrome and the memory
  logic                                                   c_valid;
  logic        [                3:0]                      c_group;
  logic        [LDPC_GROUP_BITS-1:0]                      c_flips;
  logic        [LDPC_GROUP_BITS-1:0]                      c_mask;

  // Memories of raw bits and flip masks, one pair per bank
  logic        [          BANKS-1:0]                      raw_write;
  logic        [          BANKS-1:0]                      mask_write;
  logic        [          BANKS-1:0][LDPC_GROUP_BITS-1:0] mask_write_data;
  logic        [          BANKS-1:0][                3:0] mask_write_addr;
  logic        [          BANKS-1:0]                      bank_read;
  logic        [          BANKS-1:0][                3:0] bank_read_addr;
  logic        [          BANKS-1:0][LDPC_GROUP_BITS-1:0] raw_read_data;
  logic        [          BANKS-1:0][LDPC_GROUP_BITS-1:0] mask_read_data;
  logic        [LDPC_GROUP_BITS-1:0]                      ram_mask;

  // Combinational decision values
  counts_t                                                a_counts;
  logic        [LDPC_GROUP_BITS-1:0]                      b_flips;
  logic                                                   b_any_flip;
  logic                                                   c_any_flip;
  logic                                                   syndrome_zero;
  logic                                                   stop_converged;
  logic                                                   deciding;
  logic                                                   last_decision;
  logic        [                4:0]                      iteration_report;
  syndrome_t                                              syndrome_update;

  // Unload pipeline
  logic        [                3:0]                      unload_count;
  logic                                                   unloading;
  logic                                                   u_valid;
  logic                                                   u_bank;
  logic        [                3:0]                      u_group;
  logic                                                   p_valid;
  logic                                                   p_last;
  logic        [  GROUP_COLUMNS-1:0][                7:0] p_counts;
  logic                                                   s_valid;
  logic                                                   s_last;
  logic        [          POP_W-1:0]                      s_sum;
  logic        [       ERRCNT_W-1:0]                      error_total;

  // Bank summary, a load fills the lowest free bank
  always_comb begin
    any_ready   = 1'b0;
    any_loading = 1'b0;
    any_free    = 1'b0;
    ready_bank  = 1'b0;
    fill_bank   = 1'b0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      bank_done[b] = bank_state[b] == BANK_DONE;
      if (bank_state[b] == BANK_READY) begin
        any_ready  = 1'b1;
        ready_bank = 1'(b);
      end
      if (bank_state[b] == BANK_FREE) begin
        any_free  = 1'b1;
        fill_bank = 1'(b);
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (bank_state[b] == BANK_LOADING) begin
        any_loading = 1'b1;
        fill_bank   = 1'(b);
      end
    end
  end

  assign finished_bank = (bank_done[0] && bank_done[1]) ? older_done : bank_done[1];
  assign load_ready = any_free && !any_loading && !any_ready;

  assign deciding = state == CORE_DECODE;
  assign last_decision = iteration_count == iteration_limit - 5'd1 && group == 4'(GROUPS - 1);
  assign syndrome_zero = ~|syndrome;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_select[g] = group == 4'(g);
    end
  end

  // Count unsatisfied checks, each circulant choosing among its fixed rotations
  for (genvar k = 0; k < GROUP_COLUMNS; k++) begin : g_count
    logic [ROWS-1:0][Z-1:0] aligned;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      // Each rotation reads a different window of the doubled row
      /* verilator lint_off UNUSEDSIGNAL */
      logic [2*Z-1:0] doubled;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [GROUPS-1:0][Z-1:0] terms;

      assign doubled = {syndrome[r], syndrome[r]};

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        localparam logic [7:0] SHIFT = LDPC_CIRCULANT[r][g*GROUP_COLUMNS+k];

        if (SHIFT != 8'hff) begin : g_present
          assign terms[g] = group_select[g] ? doubled[(Z-int'(SHIFT))+:Z] : '0;
        end else begin : g_absent
          assign terms[g] = '0;
        end
      end

      always_comb begin
        aligned[r] = '0;
        for (int g = 0; g < GROUPS; g++) begin
          aligned[r] = aligned[r] | terms[g];
        end
      end
    end

    for (genvar j = 0; j < Z; j++) begin : g_bit
      always_comb begin
        a_counts[k][j] = '0;
        for (int r = 0; r < ROWS; r++) begin
          a_counts[k][j] = a_counts[k][j] + COUNT_W'(aligned[r][j]);
        end
      end
    end
  end

  // Decide flips on energy against the threshold of the iteration
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      b_group_select[g] = b_group == 4'(g);
    end
  end

  for (genvar k = 0; k < GROUP_COLUMNS; k++) begin : g_flip
    logic [LDPC_MAX_ITERATIONS-1:0][COUNT_W-1:0] schedule;
    logic [COUNT_W-1:0] threshold;

    // Pick the column's schedule by group, then the iteration's entry
    always_comb begin
      schedule = '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (b_group_select[g]) begin
          schedule = schedule | LDPC_FLIP_THRESHOLD[g*GROUP_COLUMNS+k];
        end
      end
    end

    assign threshold = schedule[b_iteration];

    for (genvar j = 0; j < Z; j++) begin : g_bit
      logic [COUNT_W-1:0] energy;
      assign energy = b_counts[k][j] + COUNT_W'(ram_mask[k*Z+j]);
      assign b_flips[k*Z+j] = b_valid && energy >= threshold;
    end
  end

  assign b_any_flip = |b_flips;
  assign c_any_flip = c_valid && |c_flips;
  assign stop_converged = (state == CORE_DECODE || state == CORE_FLUSH) && syndrome_zero
      && !b_any_flip && !c_any_flip;
  assign iteration_report = (group == 4'd0) ? iteration_count : iteration_count + 5'd1;
  assign end_failed = state == CORE_FLUSH && !stop_converged && group == 4'd2;
  assign end_decode = stop_converged || end_failed || preempt;
  assign start = any_ready && (state == CORE_IDLE || end_decode);

  // Fold stage C into the syndrome
  anf_bf_fold fold (
      .group   (c_group),
      .bits    (c_flips),
      .syndrome(syndrome_update)
  );

  // Bank states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_state   <= {BANKS{BANK_FREE}};
      active_bank  <= 1'b0;
      older_done   <= 1'b0;
      unload_bank  <= 1'b0;
      unloading    <= 1'b0;
      unload_count <= '0;
    end else begin
      // Load into the free bank, the syndrome comes with its end
      if (load_valid && load_group == '0) begin
        bank_state[fill_bank] <= BANK_LOADING;
      end
      if (syndrome_valid) begin
        bank_state[fill_bank] <= BANK_READY;
      end

      // Close the active decode
      if ((state == CORE_DECODE || state == CORE_FLUSH) && end_decode) begin
        // A preempted codeword is queued again even if it converges now
        if (preempt) begin
          bank_state[active_bank] <= BANK_FREE;
        end else begin
          bank_state[active_bank] <= BANK_DONE;
          if (!bank_done[!active_bank]) begin
            older_done <= active_bank;
          end
        end
      end
      if (start) begin
        bank_state[ready_bank] <= BANK_ACTIVE;
        active_bank            <= ready_bank;
      end

      // Hand the finished codeword out
      if (unload_start) begin
        bank_state[finished_bank] <= BANK_UNLOADING;
        older_done                <= !finished_bank;
        unload_bank               <= finished_bank;
        unloading                 <= 1'b1;
        unload_count              <= '0;
      end else if (unloading) begin
        unload_count <= unload_count + 4'd1;
        if (unload_count == 4'(GROUPS - 1)) begin
          unloading               <= 1'b0;
          bank_state[unload_bank] <= BANK_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid && load_group == '0) begin
      bank_tag[fill_bank] <= load_tag;
    end
    if (syndrome_valid) begin
      spare_syndrome <= load_syndrome;
    end
    if ((state == CORE_DECODE || state == CORE_FLUSH) && end_decode) begin
      bank_converged[active_bank] <= stop_converged;
      if (stop_converged) begin
        bank_iterations[active_bank] <= (iteration_report > iteration_limit) ? iteration_limit
            : iteration_report;
      end else begin
        bank_iterations[active_bank] <= iteration_limit;
      end
    end
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= CORE_IDLE;
      group           <= '0;
      iteration_count <= '0;
      b_valid         <= 1'b0;
      c_valid         <= 1'b0;
    end else begin
      b_valid <= 1'b0;
      c_valid <= b_valid && !stop_converged;

      case (state)
        CORE_IDLE: begin
        end
        CORE_DECODE, CORE_FLUSH: begin
          if (group == 4'(GROUPS - 1)) begin
            group           <= '0;
            iteration_count <= iteration_count + 5'd1;
          end else begin
            group <= group + 4'd1;
          end
          if (state == CORE_DECODE) begin
            b_valid <= 1'b1;
            if (last_decision) begin
              state <= CORE_FLUSH;
            end
          end
          if (end_decode) begin
            state   <= CORE_IDLE;
            b_valid <= 1'b0;
            c_valid <= 1'b0;
          end
        end
        default: state <= CORE_IDLE;
      endcase

      // Start the waiting codeword at once
      if (start) begin
        state           <= CORE_DECODE;
        group           <= '0;
        iteration_count <= '0;
        b_valid         <= 1'b0;
        c_valid         <= 1'b0;
      end
    end
  end

  // Pipeline data, no reset needed
  always_ff @(posedge clk) begin
    b_group     <= group;
    b_iteration <= iteration_count[3:0];
    b_counts    <= a_counts;
    c_group     <= b_group;
    c_flips     <= b_flips;
    c_mask      <= ram_mask ^ b_flips;
  end

  // Take the syndrome from the load when a decode starts
  always_ff @(posedge clk) begin
    if (start) begin
      syndrome <= spare_syndrome;
    end else if (c_valid) begin
      syndrome <= syndrome ^ syndrome_update;
    end
  end

  // Memories
  assign ram_mask = mask_read_data[active_bank];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    assign raw_write[b] = load_valid && fill_bank == 1'(b);
    assign mask_write[b] = raw_write[b] || (c_valid && active_bank == 1'(b));
    assign mask_write_data[b] = raw_write[b] ? '0 : c_mask;
    assign mask_write_addr[b] = raw_write[b] ? load_group : c_group;
    assign bank_read[b] = (deciding && active_bank == 1'(b)) || (unloading && unload_bank == 1'(b));
    assign bank_read_addr[b] = (unloading && unload_bank == 1'(b)) ? unload_count : group;

    anf_ram_1r1w #(
        .WIDTH(LDPC_GROUP_BITS),
        .DEPTH(GROUPS)
    ) raw_memory (
        .clk       (clk),
        .write     (raw_write[b]),
        .write_addr(load_group),
        .write_data(load_data),
        .read      (unloading && unload_bank == 1'(b)),
        .read_addr (unload_count),
        .read_data (raw_read_data[b])
    );

    anf_ram_1r1w #(
        .WIDTH(LDPC_GROUP_BITS),
        .DEPTH(GROUPS)
    ) mask_memory (
        .clk       (clk),
        .write     (mask_write[b]),
        .write_addr(mask_write_addr[b]),
        .write_data(mask_write_data[b]),
        .read      (bank_read[b]),
        .read_addr (bank_read_addr[b]),
        .read_data (mask_read_data[b])
    );
  end

  // Unload corrected bits and count flips
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_valid     <= 1'b0;
      p_valid     <= 1'b0;
      p_last      <= 1'b0;
      s_valid     <= 1'b0;
      s_last      <= 1'b0;
      unload_done <= 1'b0;
      error_total <= '0;
    end else begin
      u_valid     <= unloading;
      p_valid     <= u_valid;
      p_last      <= u_valid && u_group == 4'(GROUPS - 1);
      s_valid     <= p_valid;
      s_last      <= p_last;
      unload_done <= s_last;
      if (unload_start) begin
        error_total <= '0;
      end else if (s_valid) begin
        error_total <= error_total + ERRCNT_W'(s_sum);
      end
    end
  end

  always_ff @(posedge clk) begin
    u_group <= unload_count;
    u_bank  <= unload_bank;
    for (int k = 0; k < GROUP_COLUMNS; k++) begin
      p_counts[k] <= 8'($countones(mask_read_data[u_bank][k*Z+:Z]));
    end
    begin
      logic [POP_W-1:0] total;
      total = '0;
      for (int k = 0; k < GROUP_COLUMNS; k++) begin
        total = total + POP_W'(p_counts[k]);
      end
      s_sum <= total;
    end
  end

  // Outputs
  assign decoding     = state == CORE_DECODE || state == CORE_FLUSH;
  assign waiting      = any_ready;
  assign iteration    = iteration_count;
  assign active_tag   = bank_tag[active_bank];
  assign finished     = |bank_done;
  assign converged    = bank_converged[finished_bank];
  assign iterations   = bank_iterations[finished_bank];
  assign finished_tag = bank_tag[finished_bank];
  assign unload_valid = u_valid;
  assign unload_group = u_group;
  assign unload_data  = raw_read_data[u_bank] ^ mask_read_data[u_bank];
  assign errors       = error_total;

`ifndef SYNTHESIS
  load_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && load_group == '0 |-> load_ready);
  load_to_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && load_group != '0 |-> any_loading);
  syndrome_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) syndrome_valid |-> any_loading);
  unload_when_finished :
  assert property (@(posedge clk) disable iff (!rst_n) unload_start |-> finished && !unloading);
  preempt_when_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) preempt |-> decoding && any_ready);
  limit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      iteration_limit >= 5'd1 && iteration_limit <= 5'd16);
  active_is_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      decoding |-> bank_state[active_bank] == BANK_ACTIVE);
`endif

endmodule
