// Layered offset min-sum decoder

module anf_ms
  import anf_pkg::*;
  import anf_ms_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decoder settings
    input logic [LLR_ENTRIES-1:0][LLR_W-1:0] llr_table,
    input logic [            2:0]            offset,
    input logic [            4:0]            max_iter,

    // Read positions in
    input  logic       in_valid,
    output logic       in_ready,
    input  anf_ms_in_t in_data,

    // Decisions out
    output logic        out_valid,
    input  logic        out_ready,
    output anf_ms_out_t out_data
);

  localparam int unsigned Z = 128;
  localparam int unsigned W = MS_APP_W;
  localparam int unsigned SW = 2 * MS_MAG_W + MS_EDGE_W;
  localparam int unsigned BEATS = MS_IN_BEATS;
  localparam int unsigned BUFFER_W = 2 * Z * (W + 1);
  localparam int unsigned SIGN_DEPTH = MS_LAYERS * MS_PAIR_SLOTS;
  localparam int unsigned HARD_ZERO = 8;

  typedef enum logic [1:0] {
    ST_LOAD,
    ST_DECODE,
    ST_UNLOAD
  } state_e;

  state_e                                       state;

  // Load
  logic                                         load_take;
  logic   [          5:0]                       load_count;
  logic                                         load_valid;
  logic   [          5:0]                       load_beat;
  logic                                         load_level3;
  logic   [MS_BEAT_W-1:0]                       load_hard;
  logic   [MS_BEAT_W-1:0]                       load_low;
  logic   [MS_BEAT_W-1:0]                       load_high;
  logic   [          1:0][        Z-1:0][W-1:0] load_llr;

  // Settings of the decode
  logic   [          2:0]                       decode_offset;
  logic   [          4:0]                       limit;

  // Read sequencer
  logic                                         read_on;
  logic   [          2:0]                       read_layer;
  logic   [          5:0]                       read_cycle;
  logic   [          4:0]                       read_iteration;
  logic                                         read_issue;
  logic                                         read_confirm;
  logic   [          1:0]                       read_slots;
  logic   [          1:0][          5:0]        read_column;
  logic   [          1:0][          6:0]        read_shift;
  logic   [          4:0]                       read_pair;

  // Read pass inputs one cycle later
  logic                                         r1_valid;
  logic                                         r1_last;
  logic   [          2:0]                       r1_layer;
  logic   [          4:0]                       r1_pair;
  logic   [          4:0]                       r1_iteration;
  logic                                         r1_first_iteration;
  logic                                         r1_confirm;
  logic   [          1:0]                       r1_slots;
  logic   [          1:0][          6:0]        r1_shift;

  // Posterior banks: even columns in bank 0, odd in bank 1, address column / 2
  logic   [          1:0]                       app_read;
  logic   [          1:0][          5:0]        app_read_addr;
  logic   [          1:0][      Z*W-1:0]        app_read_data;
  logic   [          1:0]                       app_write;
  logic   [          1:0][          5:0]        app_write_addr;
  logic   [          1:0][      Z*W-1:0]        app_write_data;

  // Other memories
  logic                                         hard_read;
  logic   [MS_BEAT_W-1:0]                       hard_read_data;
  logic   [      2*Z-1:0]                       sign_read_data;
  logic   [     Z*SW-1:0]                       state_read_data;
  logic                                         buffer_write;
  logic   [          4:0]                       buffer_write_addr;
  logic   [ BUFFER_W-1:0]                       buffer_write_data;
  logic                                         buffer_read;
  logic   [          4:0]                       buffer_read_addr;
  logic   [ BUFFER_W-1:0]                       buffer_read_data;
  logic                                         sign_write;
  logic   [          7:0]                       sign_write_addr;
  logic   [      2*Z-1:0]                       sign_write_data;
  logic                                         state_write;
  logic   [          2:0]                       state_write_addr;
  logic   [     Z*SW-1:0]                       state_write_data;

  // Read pass results
  logic                                         pass_valid;
  logic   [          2:0]                       pass_layer;
  logic   [          4:0]                       pass_iteration;
  logic                                         pass_confirm;
  logic                                         pass_satisfied;
  logic   [        Z-1:0][ MS_MAG_W-1:0]        pass_mag1;
  logic   [        Z-1:0][ MS_MAG_W-1:0]        pass_mag2;
  logic   [        Z-1:0][MS_EDGE_W-1:0]        pass_index;
  logic   [        Z-1:0]                       pass_parity;

  // Write pass results
  logic                                         write_busy;
  logic                                         write_done;
  logic   [          4:0]                       write_iteration;
  logic                                         write_satisfied;
  logic                                         write_flipped;

  // Stop rule
  logic   [          2:0]                       streak;
  logic                                         stop;
  logic                                         stop_converged;
  logic   [          4:0]                       stop_iterations;
  logic                                         kill;
  logic                                         converged;
  logic   [          4:0]                       iterations;

  // Unload
  logic                                         unload_start;
  logic                                         unload_busy;
  logic                                         unload_done;
  logic                                         unload_read;
  logic   [          5:0]                       unload_addr;

  // Schedule table lookups
  function automatic int pair_column(logic [2:0] layer, logic [4:0] pair, int slot);
    int column;
    column = -1;
    if (32'(layer) < MS_LAYERS) begin
      column = slot == 0 ? MS_EVEN_COLUMN[layer][pair] : MS_ODD_COLUMN[layer][pair];
    end
    return column;
  endfunction

  function automatic int pair_shift(logic [2:0] layer, logic [4:0] pair, int slot);
    int shift;
    shift = 0;
    if (32'(layer) < MS_LAYERS) begin
      shift = slot == 0 ? MS_EVEN_SHIFT[layer][pair] : MS_ODD_SHIFT[layer][pair];
    end
    return shift;
  endfunction

  function automatic logic [5:0] layer_pairs(logic [2:0] layer);
    logic [5:0] pairs;
    pairs = '0;
    for (int l = 0; l < MS_LAYERS; l++) begin
      if (layer == 3'(l)) begin
        pairs = 6'(MS_LAYER_PAIRS[l]);
      end
    end
    return pairs;
  endfunction

  function automatic logic [5:0] layer_gap(logic [2:0] layer);
    logic [5:0] gap;
    gap = '0;
    for (int l = 0; l < MS_LAYERS; l++) begin
      if (layer == 3'(l)) begin
        gap = 6'(MS_LAYER_GAP[l]);
      end
    end
    return gap;
  endfunction

  assign in_ready  = state == ST_LOAD;
  assign load_take = in_valid && in_ready;

  // Map read bits to channel LLRs
  for (genvar i = 0; i < MS_BEAT_W; i++) begin : g_map
    logic [3:0] entry;
    assign entry = load_level3 ? {1'b0, load_hard[i], load_low[i], load_high[i]}
        : 4'(HARD_ZERO) + 4'(load_hard[i]);
    assign load_llr[i/Z][i%Z] = W'(signed'(llr_table[entry]));
  end

  // Register the input beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
      load_count <= '0;
    end else begin
      load_valid <= load_take;
      if (load_take) begin
        load_count <= (load_count == 6'(BEATS - 1)) ? '0 : load_count + 6'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_take) begin
      load_beat   <= load_count;
      load_level3 <= in_data.level3;
      load_hard   <= in_data.hard;
      load_low    <= in_data.strobe_low;
      load_high   <= in_data.strobe_high;
    end
    if (load_take && load_count == 6'(BEATS - 1)) begin
      decode_offset <= offset;
      limit         <= (max_iter == '0 || max_iter > 5'(MS_MAX_ITER)) ? 5'(MS_MAX_ITER) : max_iter;
    end
  end

  // Walk the layers, pairs first, then the gap to the next layer
  assign read_pair = read_cycle[4:0];
  assign read_issue = state == ST_DECODE && read_on && !load_valid && read_cycle < layer_pairs(
      read_layer
  );
  assign read_confirm = read_iteration > limit;

  for (genvar s = 0; s < 2; s++) begin : g_lookup
    int column;
    assign column = pair_column(read_layer, read_pair, s);
    assign read_slots[s] = column >= 0;
    assign read_column[s] = 6'(column >>> 1);
    assign read_shift[s] = 7'(pair_shift(read_layer, read_pair, s));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_on        <= 1'b0;
      read_layer     <= '0;
      read_cycle     <= '0;
      read_iteration <= '0;
    end else if (state != ST_DECODE) begin
      read_on        <= 1'b1;
      read_layer     <= '0;
      read_cycle     <= '0;
      read_iteration <= 5'd1;
    end else if (read_on && !load_valid) begin
      if (read_cycle == layer_gap(read_layer) - 6'd1) begin
        read_cycle <= '0;
        if (read_layer == 3'(MS_LAYERS - 1)) begin
          read_layer     <= '0;
          read_iteration <= read_iteration + 5'd1;
          if (read_confirm) begin
            read_on <= 1'b0;
          end
        end else begin
          read_layer <= read_layer + 3'd1;
        end
      end else begin
        read_cycle <= read_cycle + 6'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= read_issue && !kill;
    end
  end

  always_ff @(posedge clk) begin
    r1_last            <= read_cycle == layer_pairs(read_layer) - 6'd1;
    r1_layer           <= read_layer;
    r1_pair            <= read_pair;
    r1_iteration       <= read_iteration;
    r1_first_iteration <= read_iteration == 5'd1;
    r1_confirm         <= read_confirm;
    r1_slots           <= read_slots;
    r1_shift           <= read_shift;
  end

  // Posterior bank ports
  for (genvar s = 0; s < 2; s++) begin : g_bank
    assign app_read[s]      = read_issue || unload_read;
    assign app_read_addr[s] = (state == ST_UNLOAD) ? unload_addr : read_column[s];

    anf_ram_1r1w #(
        .WIDTH(Z * W),
        .DEPTH(BEATS)
    ) u_app (
        .clk       (clk),
        .write     (load_valid ? 1'b1 : app_write[s]),
        .write_addr(load_valid ? load_beat : app_write_addr[s]),
        .write_data(load_valid ? load_llr[s] : app_write_data[s]),
        .read      (app_read[s]),
        .read_addr (app_read_addr[s]),
        .read_data (app_read_data[s])
    );
  end

  assign hard_read = unload_read;

  anf_ram_1r1w #(
      .WIDTH(MS_BEAT_W),
      .DEPTH(BEATS)
  ) u_hard (
      .clk       (clk),
      .write     (load_valid),
      .write_addr(load_beat),
      .write_data(load_hard),
      .read      (hard_read),
      .read_addr (unload_addr),
      .read_data (hard_read_data)
  );

  // Message signs per layer and pair
  anf_ram_1r1w #(
      .WIDTH(2 * Z),
      .DEPTH(SIGN_DEPTH)
  ) u_sign (
      .clk       (clk),
      .write     (sign_write),
      .write_addr(sign_write_addr),
      .write_data(sign_write_data),
      .read      (read_issue),
      .read_addr ({read_layer, read_pair}),
      .read_data (sign_read_data)
  );

  // Minima and index per layer, read once at the start of its pass
  anf_ram_1r1w #(
      .WIDTH(Z * SW),
      .DEPTH(8)
  ) u_state (
      .clk       (clk),
      .write     (state_write),
      .write_addr(state_write_addr),
      .write_data(state_write_data),
      .read      (read_issue && read_cycle == '0),
      .read_addr (read_layer),
      .read_data (state_read_data)
  );

  // Variable-to-check values between the read and the write pass
  anf_ram_1r1w #(
      .WIDTH(BUFFER_W),
      .DEPTH(MS_PAIR_SLOTS)
  ) u_buffer (
      .clk       (clk),
      .write     (buffer_write),
      .write_addr(buffer_write_addr),
      .write_data(buffer_write_data),
      .read      (buffer_read),
      .read_addr (buffer_read_addr),
      .read_data (buffer_read_data)
  );

  anf_ms_read #(
      .Z(Z)
  ) u_read (
      .clk                 (clk),
      .rst_n               (rst_n),
      .kill                (kill),
      .offset              (decode_offset),
      .read_valid          (r1_valid),
      .read_last           (r1_last),
      .read_layer          (r1_layer),
      .read_pair           (r1_pair),
      .read_iteration      (r1_iteration),
      .read_first_iteration(r1_first_iteration),
      .read_confirm        (r1_confirm),
      .read_slots          (r1_slots),
      .read_shift          (r1_shift),
      .app_data            (app_read_data),
      .sign_data           (sign_read_data),
      .state_data          (state_read_data),
      .buffer_write        (buffer_write),
      .buffer_addr         (buffer_write_addr),
      .buffer_data         (buffer_write_data),
      .done_valid          (pass_valid),
      .done_layer          (pass_layer),
      .done_iteration      (pass_iteration),
      .done_confirm        (pass_confirm),
      .done_satisfied      (pass_satisfied),
      .done_mag1           (pass_mag1),
      .done_mag2           (pass_mag2),
      .done_index          (pass_index),
      .done_parity         (pass_parity),
      .state_write         (state_write),
      .state_addr          (state_write_addr),
      .state_write_data    (state_write_data)
  );

  anf_ms_write #(
      .Z(Z)
  ) u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (kill),
      .start          (pass_valid && !pass_confirm && !kill),
      .start_layer    (pass_layer),
      .start_iteration(pass_iteration),
      .start_satisfied(pass_satisfied),
      .mag1           (pass_mag1),
      .mag2           (pass_mag2),
      .index          (pass_index),
      .parity         (pass_parity),
      .buffer_read    (buffer_read),
      .buffer_addr    (buffer_read_addr),
      .buffer_data    (buffer_read_data),
      .sign_write     (sign_write),
      .sign_addr      (sign_write_addr),
      .sign_data      (sign_write_data),
      .app_write      (app_write),
      .app_addr       (app_write_addr),
      .app_data       (app_write_data),
      .busy           (write_busy),
      .done_valid     (write_done),
      .done_iteration (write_iteration),
      .done_satisfied (write_satisfied),
      .done_flipped   (write_flipped)
  );

  // Stop after seven layers in a row held with no decision changed. Past the
  // limit, read passes without write back confirm the layers still missing.
  always_comb begin
    stop            = 1'b0;
    stop_converged  = 1'b0;
    stop_iterations = write_iteration;
    if (state == ST_DECODE && write_done) begin
      stop           = write_satisfied && !write_flipped && streak == 3'(MS_LAYERS - 1);
      stop_converged = 1'b1;
    end
    if (state == ST_DECODE && pass_valid && pass_confirm) begin
      stop            = !pass_satisfied || streak == 3'(MS_LAYERS - 1);
      stop_converged  = pass_satisfied;
      stop_iterations = limit;
    end
  end

  assign kill = stop || state != ST_DECODE;

  // Decoder state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_LOAD;
      streak       <= '0;
      converged    <= 1'b0;
      iterations   <= '0;
      unload_start <= 1'b0;
    end else begin
      unload_start <= 1'b0;
      case (state)
        ST_LOAD: begin
          streak <= '0;
          if (load_take && load_count == 6'(BEATS - 1)) begin
            state <= ST_DECODE;
          end
        end
        ST_DECODE: begin
          if (write_done) begin
            streak <= (write_satisfied && !write_flipped) ? streak + 3'd1 : '0;
          end
          if (pass_valid && pass_confirm) begin
            streak <= streak + 3'd1;
          end
          if (stop) begin
            state        <= ST_UNLOAD;
            converged    <= stop_converged;
            iterations   <= stop_iterations;
            unload_start <= 1'b1;
          end
        end
        default: begin
          if (unload_done) begin
            state <= ST_LOAD;
          end
        end
      endcase
    end
  end

  anf_ms_unload #(
      .Z(Z)
  ) u_unload (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (unload_start),
      .converged (converged),
      .iterations(iterations),
      .read      (unload_read),
      .read_addr (unload_addr),
      .app_data  (app_read_data),
      .hard_data (hard_read_data),
      .busy      (unload_busy),
      .done      (unload_done),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data)
  );

`ifndef SYNTHESIS
  // Input handshake
  hold_in_valid :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid);
  hold_in_data :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(in_data));
  last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_take |-> in_data.last == (load_count == 6'(BEATS - 1)));

  // Output handshake
  hold_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  hold_out_data :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ));

  // Columns read by a pass and not yet written back
  logic [2*BEATS-1:0] pending_columns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_columns <= '0;
    end else if (state != ST_DECODE) begin
      pending_columns <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (read_issue && !read_confirm && read_slots[s]) begin
          pending_columns[2*read_column[s]+s] <= 1'b1;
        end
        if (app_write[s]) begin
          pending_columns[2*app_write_addr[s]+s] <= 1'b0;
        end
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_hazard
    read_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_issue && read_slots[s] |-> !pending_columns[2*read_column[s]+s]);
  end

  // The schedule keeps the write and read passes apart
  one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) load_valid |-> app_write == '0);
  quiet_unload :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_UNLOAD |-> app_write == '0);
  stop_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_DECODE |-> !(write_done && pass_valid && pass_confirm));
  unload_only :
  assert property (@(posedge clk) disable iff (!rst_n) unload_busy |-> state == ST_UNLOAD);
  write_in_decode :
  assert property (@(posedge clk) disable iff (!rst_n) write_busy |-> state == ST_DECODE);
`endif

endmodule
