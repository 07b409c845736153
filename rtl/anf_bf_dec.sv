// Bit-flipping decoder core

module anf_bf_dec
  import anf_pkg::*;
  import anf_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [4:0] iteration_limit,
    input logic load_valid,
    input logic [3:0] load_group,
    input logic [LDPC_GROUP_BITS-1:0] load_data,
    input logic preempt,
    output logic idle,
    output logic decoding,
    output logic [4:0] iteration,
    output logic finished,
    output logic converged,
    output logic [4:0] iterations,
    input logic unload_start,
    input logic release_done,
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
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned POP_W = 11;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_SETTLE,
    ST_DECODE,
    ST_FLUSH,
    ST_DONE
  } state_e;

  typedef logic [ROWS-1:0][Z-1:0] syndrome_t;
  typedef logic [GROUP_COLUMNS-1:0][Z-1:0][COUNT_W-1:0] counts_t;

  // Shift of one circulant of a group, negative when the circulant is zero
  function automatic int circulant_shift(logic [2:0] row, logic [3:0] group, int slot);
    int column;
    column = int'(group) * GROUP_COLUMNS + slot;
    if (column >= LDPC_COLUMNS) begin
      return -1;
    end
    return LDPC_SHIFT[int'(row)][column];
  endfunction

  function automatic int column_threshold(logic [3:0] group, int slot, logic relaxed);
    int column;
    column = int'(group) * GROUP_COLUMNS + slot;
    if (column >= LDPC_COLUMNS) begin
      return 7;
    end
    return relaxed ? LDPC_THRESHOLD_RELAXED[column] : LDPC_THRESHOLD[column];
  endfunction

  // Aligned: out[j] = x[(j - s) mod Z]
  function automatic logic [Z-1:0] rotate_up(logic [Z-1:0] x, int shift);
    return Z'({x, x} >> (Z - shift));
  endfunction

  // Circulant product: out[i] = x[(i + s) mod Z]
  function automatic logic [Z-1:0] rotate_down(logic [Z-1:0] x, int shift);
    return Z'({x, x} >> shift);
  endfunction

  state_e                                 state;
  syndrome_t                              syndrome;
  logic      [                  3:0]      group;
  logic      [                  4:0]      iteration_count;
  logic                                   relaxed;
  logic                                   iteration_flips;

  // Stage B: counts of the decision made one cycle earlier
  logic                                   b_valid;
  logic      [                  3:0]      b_group;
  logic                                   b_first_iteration;
  counts_t                                b_counts;

  // Stage C: flips on their way into the syndrome and the memory
  logic                                   c_valid;
  logic      [                  3:0]      c_group;
  logic      [  LDPC_GROUP_BITS-1:0]      c_flips;
  logic      [  LDPC_GROUP_BITS-1:0]      c_raw;
  logic      [  LDPC_GROUP_BITS-1:0]      c_mask;

  // Memory of raw bits and flip mask
  logic                                   ram_read;
  logic      [                  3:0]      ram_read_addr;
  logic      [2*LDPC_GROUP_BITS-1:0]      ram_read_data;
  logic      [  LDPC_GROUP_BITS-1:0]      ram_raw;
  logic      [  LDPC_GROUP_BITS-1:0]      ram_mask;

  // Combinational decision values
  counts_t                                a_counts;
  logic      [  LDPC_GROUP_BITS-1:0]      b_flips;
  logic                                   b_any_flip;
  logic                                   c_any_flip;
  logic                                   relaxed_now;
  logic                                   syndrome_zero;
  logic                                   stop_converged;
  logic                                   deciding;
  logic                                   last_decision;
  logic      [                  4:0]      iteration_report;
  syndrome_t                              syndrome_update;

  // Unload pipeline
  logic      [                  3:0]      unload_count;
  logic                                   unload_read;
  logic                                   unloading;
  logic                                   u_valid;
  logic      [                  3:0]      u_group;
  logic                                   p_valid;
  logic                                   p_last;
  logic      [    GROUP_COLUMNS-1:0][7:0] p_counts;
  logic                                   s_valid;
  logic                                   s_last;
  logic      [            POP_W-1:0]      s_sum;
  logic      [         ERRCNT_W-1:0]      error_total;

  assign ram_raw       = ram_read_data[LDPC_GROUP_BITS-1:0];
  assign ram_mask      = ram_read_data[2*LDPC_GROUP_BITS-1:LDPC_GROUP_BITS];
  assign deciding      = state == ST_DECODE;
  assign last_decision = iteration_count == iteration_limit - 5'd1 && group == 4'(GROUPS - 1);
  assign syndrome_zero = ~|syndrome;

  // Count unsatisfied checks of the current group
  for (genvar k = 0; k < GROUP_COLUMNS; k++) begin : g_count
    logic [ROWS-1:0][Z-1:0] aligned;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      int shift;
      assign shift = circulant_shift(3'(r), group, k);
      assign aligned[r] = (shift >= 0) ? rotate_up(syndrome[r], shift) : '0;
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

  // Decide flips on energy against the column threshold
  assign relaxed_now = relaxed || (b_group == 4'd0 && !b_first_iteration && !iteration_flips);

  for (genvar k = 0; k < GROUP_COLUMNS; k++) begin : g_flip
    int threshold;
    assign threshold = column_threshold(b_group, k, relaxed_now);

    for (genvar j = 0; j < Z; j++) begin : g_bit
      logic [COUNT_W-1:0] energy;
      assign energy = b_counts[k][j] + COUNT_W'(ram_mask[k*Z+j]);
      assign b_flips[k*Z+j] = b_valid && int'(energy) >= threshold;
    end
  end

  assign b_any_flip = |b_flips;
  assign c_any_flip = c_valid && |c_flips;
  assign stop_converged = (state == ST_DECODE || state == ST_FLUSH) && syndrome_zero && !b_any_flip
      && !c_any_flip;
  assign iteration_report = (group == 4'd0) ? iteration_count : iteration_count + 5'd1;

  // Fold stage C into the syndrome
  for (genvar r = 0; r < ROWS; r++) begin : g_fold
    logic [GROUP_COLUMNS-1:0][Z-1:0] rotated;

    for (genvar k = 0; k < GROUP_COLUMNS; k++) begin : g_column
      int shift;
      assign shift = circulant_shift(3'(r), c_group, k);
      assign rotated[k] = (shift >= 0) ? rotate_down(c_flips[k*Z+:Z], shift) : '0;
    end

    always_comb begin
      syndrome_update[r] = '0;
      for (int k = 0; k < GROUP_COLUMNS; k++) begin
        syndrome_update[r] = syndrome_update[r] ^ rotated[k];
      end
    end
  end

  // Control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= ST_IDLE;
      group           <= '0;
      iteration_count <= '0;
      relaxed         <= 1'b0;
      iteration_flips <= 1'b0;
      converged       <= 1'b0;
      iterations      <= '0;
      b_valid         <= 1'b0;
      c_valid         <= 1'b0;
      unloading       <= 1'b0;
      unload_count    <= '0;
    end else begin
      b_valid <= 1'b0;
      c_valid <= 1'b0;

      // Track flips per iteration
      if (b_valid) begin
        relaxed <= relaxed_now;
        if (b_group == 4'd0) begin
          iteration_flips <= b_any_flip;
        end else begin
          iteration_flips <= iteration_flips || b_any_flip;
        end
      end

      // Unload in the background, because the next load only writes groups
      // that have already been read
      if (unload_start) begin
        unloading    <= 1'b1;
        unload_count <= '0;
      end else if (unloading) begin
        unload_count <= unload_count + 4'd1;
        if (unload_count == 4'(GROUPS - 1)) begin
          unloading <= 1'b0;
        end
      end

      // Move decisions down the pipeline
      if (b_valid && !stop_converged) begin
        c_valid <= 1'b1;
      end
      if (state == ST_LOAD && load_valid) begin
        c_valid <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (load_valid) begin
            state   <= ST_LOAD;
            c_valid <= 1'b1;
          end
        end
        ST_LOAD: begin
          if (load_valid && load_group == 4'(GROUPS - 1)) begin
            state <= ST_SETTLE;
          end
        end
        ST_SETTLE: begin
          state           <= ST_DECODE;
          group           <= '0;
          iteration_count <= '0;
          relaxed         <= 1'b0;
          iteration_flips <= 1'b0;
        end
        ST_DECODE, ST_FLUSH: begin
          if (stop_converged) begin
            state <= ST_DONE;
            converged <= 1'b1;
            iterations <= (iteration_report > iteration_limit) ? iteration_limit : iteration_report;
            b_valid <= 1'b0;
            c_valid <= 1'b0;
          end else begin
            if (group == 4'(GROUPS - 1)) begin
              group           <= '0;
              iteration_count <= iteration_count + 5'd1;
            end else begin
              group <= group + 4'd1;
            end
            if (state == ST_DECODE) begin
              b_valid <= 1'b1;
              if (last_decision) begin
                state <= ST_FLUSH;
              end
            end else if (group == 4'd2) begin
              state      <= ST_DONE;
              converged  <= 1'b0;
              iterations <= iteration_limit;
            end
          end
          if (preempt) begin
            state   <= ST_IDLE;
            b_valid <= 1'b0;
            c_valid <= 1'b0;
          end
        end
        ST_DONE: begin
          if (unload_start || release_done) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Pipeline data, no reset needed
  always_ff @(posedge clk) begin
    b_group           <= group;
    b_first_iteration <= iteration_count == '0;
    b_counts          <= a_counts;
    if (state == ST_IDLE || state == ST_LOAD) begin
      c_group <= load_group;
      c_flips <= load_data;
      c_raw   <= load_data;
      c_mask  <= '0;
    end else begin
      c_group <= b_group;
      c_flips <= b_flips;
      c_raw   <= ram_raw;
      c_mask  <= ram_mask ^ b_flips;
    end
  end

  // Syndrome: cleared by the first load beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syndrome <= '0;
    end else if (state == ST_IDLE && load_valid) begin
      syndrome <= '0;
    end else if (c_valid) begin
      syndrome <= syndrome ^ syndrome_update;
    end
  end

  // Raw bits and flip mask
  assign unload_read   = unloading;
  assign ram_read      = deciding || unload_read;
  assign ram_read_addr = unload_read ? unload_count : group;

  anf_ram_1r1w #(
      .WIDTH(2 * LDPC_GROUP_BITS),
      .DEPTH(GROUPS)
  ) memory (
      .clk       (clk),
      .write     (c_valid),
      .write_addr(c_group),
      .write_data({c_mask, c_raw}),
      .read      (ram_read),
      .read_addr (ram_read_addr),
      .read_data (ram_read_data)
  );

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
      u_valid     <= unload_read;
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
    for (int k = 0; k < GROUP_COLUMNS; k++) begin
      p_counts[k] <= 8'($countones(ram_mask[k*Z+:Z]));
    end
    s_sum <= '0;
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
  assign idle         = state == ST_IDLE;
  assign decoding     = state == ST_DECODE || state == ST_FLUSH;
  assign iteration    = iteration_count;
  assign finished     = state == ST_DONE;
  assign unload_valid = u_valid;
  assign unload_group = u_group;
  assign unload_data  = ram_raw ^ ram_mask;
  assign errors       = error_total;

`ifndef SYNTHESIS
  load_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> (state == ST_IDLE && load_group == '0)
      || (state == ST_LOAD));
  unload_not_while_deciding :
  assert property (@(posedge clk) disable iff (!rst_n) unloading |-> !deciding);
  unload_when_done :
  assert property (@(posedge clk) disable iff (!rst_n) unload_start |-> state == ST_DONE);
  limit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      iteration_limit >= 5'd1 && iteration_limit <= 5'd16);
  settle_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_SETTLE |=> state == ST_DECODE);
`endif

endmodule
