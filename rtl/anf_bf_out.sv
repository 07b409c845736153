// Decoder output: de-randomize, CRC and tag check

module anf_bf_out
  import anf_pkg::*;
  import anf_ldpc_pkg::*;
#(
    parameter int unsigned ENTRY_W  = 5,
    parameter int unsigned DECODERS = 2
) (
    input logic clk,
    input logic rst_n,

    // Decoders
    input logic [DECODERS-1:0] dec_finished,
    input logic [DECODERS-1:0] dec_converged,
    input logic [DECODERS-1:0][4:0] dec_iterations,
    input logic [DECODERS-1:0][ENTRY_W-1:0] dec_entry,
    output logic [DECODERS-1:0] unload_start,
    output logic [DECODERS-1:0] release_done,
    input logic [DECODERS-1:0] unload_valid,
    input logic [DECODERS-1:0][3:0] unload_group,
    input logic [DECODERS-1:0][LDPC_GROUP_BITS-1:0] unload_data,
    input logic [DECODERS-1:0] unload_done,
    input logic [DECODERS-1:0][ERRCNT_W-1:0] dec_errors,

    // Pool
    output logic [ENTRY_W-1:0] desc_entry,
    input anf_cw_desc_t desc,
    output logic free_valid,
    output logic [ENTRY_W-1:0] free_entry,

    // Staging and results
    output logic stg_wr_valid,
    input logic stg_wr_ready,
    output anf_stg_wr_t stg_wr,
    output logic result_valid,
    input logic result_ready,
    output anf_cw_result_t result
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = 16;
  localparam int unsigned BEATS = DATA_BEATS_PER_CW;
  localparam int unsigned QUARTERS = LDPC_GROUP_BITS / DATA_W;
  localparam int unsigned DEC_W = (DECODERS <= 1) ? 1 : $clog2(DECODERS);
  localparam int unsigned CRC_LATENCY = 3;

  typedef enum logic [1:0] {
    BANK_EMPTY,
    BANK_FILLING,
    BANK_FULL
  } bank_state_e;

  typedef enum logic [1:0] {
    DR_IDLE,
    DR_START,
    DR_BEATS
  } drain_state_e;

  typedef struct packed {
    anf_cw_desc_t        desc;
    logic                converged;
    logic [4:0]          iterations;
    logic [ERRCNT_W-1:0] errors;
  } bank_meta_t;

  bank_state_e     [          BANKS-1:0] bank_state;
  bank_meta_t      [          BANKS-1:0] bank_meta;
  logic            [          BANKS-1:0] bank_started;
  logic                                  fill_bank;
  logic                                  drain_bank;
  logic                                  unloading;
  logic            [          DEC_W-1:0] unload_decoder;
  logic                                  take;
  logic            [          DEC_W-1:0] take_decoder;

  drain_state_e                          drain_state;
  logic            [                5:0] beat;
  logic                                  advance;
  logic                                  bank_read;
  logic            [                4:0] bank_read_addr;
  logic            [LDPC_GROUP_BITS-1:0] bank_read_data;
  logic            [         DATA_W-1:0] quarter;
  logic            [         DATA_W-1:0] plain;
  logic            [         DATA_W-1:0] mask;
  logic                                  rand_load;
  logic            [               63:0] seed;
  logic            [               31:0] crc;

  anf_ppa_t                              drain_ppa;
  bank_meta_t                            drain_meta;
  anf_dec_status_e                       status;

  // Check stage and result
  logic                                  drain_done;
  logic                                  drain_toggle;
  logic                                  stg_wr_toggle;
  logic                                  check_valid;
  logic                                  check_ready;
  logic            [                1:0] check_count;
  bank_meta_t                            check_meta;
  anf_tag_t                              check_tag;
  logic            [               31:0] check_crc;
  logic                                  check_toggle;
  logic                                  result_full;
  logic                                  result_toggle;

  // Choose a finished decoder, lowest first
  always_comb begin
    take_decoder = '0;
    for (int d = DECODERS - 1; d >= 0; d--) begin
      if (dec_finished[d]) begin
        take_decoder = DEC_W'(d);
      end
    end
    take = |dec_finished && !unloading && bank_state[fill_bank] == BANK_EMPTY;
  end

  assign desc_entry = dec_entry[take_decoder];
  assign free_valid = take;
  assign free_entry = dec_entry[take_decoder];

  always_comb begin
    unload_start = '0;
    release_done = '0;
    unload_start[take_decoder] = take && dec_converged[take_decoder];
    release_done[take_decoder] = take && !dec_converged[take_decoder];
  end

  // Bank bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_state     <= {BANKS{BANK_EMPTY}};
      bank_started   <= '0;
      fill_bank      <= 1'b0;
      drain_bank     <= 1'b0;
      unloading      <= 1'b0;
      unload_decoder <= '0;
    end else begin
      if (take) begin
        fill_bank <= !fill_bank;
        if (dec_converged[take_decoder]) begin
          bank_state[fill_bank] <= BANK_FILLING;
          unloading             <= 1'b1;
          unload_decoder        <= take_decoder;
        end else begin
          bank_state[fill_bank]   <= BANK_FULL;
          bank_started[fill_bank] <= 1'b1;
        end
      end
      if (unloading && unload_valid[unload_decoder]) begin
        bank_started[!fill_bank] <= 1'b1;
      end
      if (unloading && unload_done[unload_decoder]) begin
        unloading              <= 1'b0;
        bank_state[!fill_bank] <= BANK_FULL;
      end
      if (drain_done) begin
        bank_state[drain_bank]   <= BANK_EMPTY;
        bank_started[drain_bank] <= 1'b0;
        drain_bank               <= !drain_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      bank_meta[fill_bank].desc       <= desc;
      bank_meta[fill_bank].converged  <= dec_converged[take_decoder];
      bank_meta[fill_bank].iterations <= dec_iterations[take_decoder];
      bank_meta[fill_bank].errors     <= '0;
    end
    if (unloading && unload_done[unload_decoder]) begin
      bank_meta[!fill_bank].errors <= dec_errors[unload_decoder];
    end
  end

  // Corrected groups, two codewords
  anf_ram_1r1w #(
      .WIDTH(LDPC_GROUP_BITS),
      .DEPTH(BANKS * BANK_DEPTH)
  ) banks (
      .clk       (clk),
      .write     (unloading && unload_valid[unload_decoder]),
      .write_addr({!fill_bank, unload_group[unload_decoder]}),
      .write_data(unload_data[unload_decoder]),
      .read      (bank_read),
      .read_addr (bank_read_addr),
      .read_data (bank_read_data)
  );

  // Drain one bank at a time
  assign drain_meta = bank_meta[drain_bank];
  assign drain_ppa = anf_ppa_t'(drain_meta.desc.ppa);
  assign seed = {
    1'b1,
    29'd0,
    drain_ppa.slot,
    drain_meta.desc.cw_index,
    drain_ppa.plane,
    drain_ppa.page,
    drain_ppa.block,
    drain_ppa.die
  };
  assign quarter = bank_read_data[beat[1:0]*DATA_W+:DATA_W];
  assign plain = quarter ^ mask;
  assign advance = drain_state == DR_BEATS && (!stg_wr_valid || stg_wr_ready)
      && (beat != 6'(BEATS) || !check_valid);
  assign rand_load = drain_state == DR_START;

  always_comb begin
    bank_read      = 1'b0;
    bank_read_addr = {drain_bank, 4'd0};
    if (drain_state == DR_START) begin
      bank_read = 1'b1;
    end else if (advance && beat[1:0] == 2'(QUARTERS - 1)) begin
      bank_read      = 1'b1;
      bank_read_addr = {drain_bank, 4'(beat[5:2] + 4'd1)};
    end
  end

  anf_ldpc_rand randomizer (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (rand_load),
      .seed   (seed),
      .advance(advance),
      .mask   (mask)
  );

  anf_ldpc_crc crc_unit (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (advance),
      .first     (beat == '0),
      .short_beat(beat == 6'(BEATS)),
      .data      (plain),
      .crc       (crc)
  );

  // Check the tag once the CRC has settled
  always_comb begin
    if (!check_meta.converged) begin
      status = DEC_FAIL;
    end else if (check_meta.desc.parity) begin
      status = DEC_OK;
    end else if (check_crc != check_tag.crc) begin
      status = DEC_CRC;
    end else if (check_tag.lpn != check_meta.desc.lpn
        || check_tag.cw_index != check_meta.desc.cw_index) begin
      status = DEC_TAG;
    end else begin
      status = DEC_OK;
    end
  end

  assign drain_done = (drain_state == DR_IDLE && bank_started[drain_bank] && !drain_meta.converged
      && !check_valid) || (advance && beat == 6'(BEATS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_state  <= DR_IDLE;
      beat         <= '0;
      drain_toggle <= 1'b0;
      stg_wr_valid <= 1'b0;
      check_valid  <= 1'b0;
      check_ready  <= 1'b0;
      check_count  <= '0;
      result_full  <= 1'b0;
    end else begin
      if (stg_wr_valid && stg_wr_ready) begin
        stg_wr_valid <= 1'b0;
      end

      // Drain the oldest bank, a failure has no beats
      case (drain_state)
        DR_IDLE: begin
          if (bank_started[drain_bank] && drain_meta.converged) begin
            beat        <= '0;
            drain_state <= DR_START;
          end
        end
        DR_START: drain_state <= DR_BEATS;
        DR_BEATS: begin
          if (advance) begin
            beat <= beat + 6'd1;
            if (beat == 6'(BEATS)) begin
              drain_state <= DR_IDLE;
            end else begin
              stg_wr_valid <= 1'b1;
            end
          end
        end
        default:  drain_state <= DR_IDLE;
      endcase

      // Hand the codeword to the check stage
      if (drain_done) begin
        drain_toggle <= !drain_toggle;
        check_valid  <= 1'b1;
        check_ready  <= !drain_meta.converged;
        check_count  <= '0;
      end else if (check_valid && !check_ready) begin
        check_count <= check_count + 2'd1;
        if (check_count == 2'(CRC_LATENCY - 1)) begin
          check_ready <= 1'b1;
        end
      end

      // Post the result
      if (result_full && result_ready && result_valid) begin
        result_full <= 1'b0;
      end
      if (check_valid && check_ready && (!result_full || (result_ready && result_valid))) begin
        result_full <= 1'b1;
        check_valid <= 1'b0;
      end
    end
  end

  assign result_valid = result_full && !(stg_wr_valid && stg_wr_toggle == result_toggle);

  always_ff @(posedge clk) begin
    if (advance && beat != 6'(BEATS)) begin
      stg_wr.stg_slot <= drain_meta.desc.stg_slot;
      stg_wr.cw_index <= drain_meta.desc.cw_index;
      stg_wr.beat     <= beat[4:0];
      stg_wr.data     <= plain;
      stg_wr_toggle   <= drain_toggle;
    end
    if (drain_done) begin
      check_meta   <= drain_meta;
      check_toggle <= drain_toggle;
      check_tag    <= drain_meta.converged ? anf_tag_t'(plain[TAG_BYTES*8-1:0]) : '0;
    end
    if (check_valid && !check_ready && check_count == 2'(CRC_LATENCY - 1)) begin
      check_crc <= crc;
    end
    if (check_valid && check_ready && (!result_full || (result_ready && result_valid))) begin
      result.desc       <= check_meta.desc;
      result.status     <= status;
      result.errors     <= check_meta.errors;
      result.iterations <= check_meta.iterations;
      result.tag        <= check_tag;
      result_toggle     <= check_toggle;
    end
  end

`ifndef SYNTHESIS
  hold_stg_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      stg_wr_valid && !stg_wr_ready |=> stg_wr_valid && $stable(
      stg_wr
  ));
  hold_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_ready |=> result_valid && $stable(
      result
  ));
  one_unload :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(unload_start | release_done));
  result_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> !(stg_wr_valid && stg_wr_toggle == result_toggle));
`endif

endmodule
