// Decoder output: de-randomize, CRC and tag check, staging rows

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
    input logic [DECODERS-1:0] unload_valid,
    input logic [DECODERS-1:0][3:0] unload_group,
    input logic [DECODERS-1:0][LDPC_GROUP_BITS-1:0] unload_data,
    input logic [DECODERS-1:0] unload_done,
    input logic [DECODERS-1:0][ERRCNT_W-1:0] dec_errors,

    // Pool
    output logic [ENTRY_W-1:0] desc_entry,
    input anf_cw_desc_t desc,
    output logic done_valid,
    input logic done_ready,
    output logic [ENTRY_W-1:0] done_entry,
    output logic done_fail,
    output anf_dec_status_e done_status,
    output logic [4:0] done_iterations,
    output logic [ERRCNT_W-1:0] done_errors,

    // Staging and results
    output logic stg_wr_valid,
    input logic stg_wr_ready,
    output anf_stg_wr_t stg_wr,
    output logic result_valid,
    input logic result_ready,
    output anf_cw_result_t result
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned GROUPS = LDPC_GROUPS;
  localparam int unsigned ROWS = STG_ROWS_PER_CW;
  localparam int unsigned ROW_W = STG_ROW_W;
  localparam int unsigned DEC_W = (DECODERS <= 1) ? 1 : $clog2(DECODERS);
  localparam int unsigned STATE_W = 64;

  typedef enum logic [1:0] {
    BANK_EMPTY,
    BANK_FILLING,
    BANK_FULL
  } bank_state_e;

  typedef enum logic [1:0] {
    DR_IDLE,
    DR_ROWS,
    DR_RESULT,
    DR_DONE
  } drain_state_e;

  typedef struct packed {
    anf_cw_desc_t        desc;
    logic [ENTRY_W-1:0]  entry;
    logic                converged;
    anf_dec_status_e     status;
    logic [4:0]          iterations;
    logic [ERRCNT_W-1:0] errors;
    anf_tag_t            tag;
  } bank_meta_t;

  bank_state_e     [  BANKS-1:0] bank_state;
  bank_meta_t      [  BANKS-1:0] bank_meta;
  logic                          fill_bank;
  logic                          drain_bank;

  // Take and unload
  logic                          take;
  logic            [  DEC_W-1:0] take_decoder;
  logic            [  DEC_W-1:0] last_decoder;
  logic                          unloading;
  logic            [  DEC_W-1:0] unload_decoder;
  logic                          seed_load;
  logic                          checking;
  logic            [ENTRY_W-1:0] seed_entry;
  anf_ppa_t                      seed_ppa;
  logic            [STATE_W-1:0] seed;
  logic            [STATE_W-1:0] rand_state;
  logic            [STATE_W-1:0] rand_skipped;
  logic            [STATE_W-1:0] rand_stepped;
  logic            [  ROW_W-1:0] rand_mask;
  logic                          group_valid;
  logic            [        3:0] group_index;
  logic            [  ROW_W-1:0] group_data;
  logic                          plain_valid;
  logic            [        3:0] plain_group;
  logic            [  ROW_W-1:0] plain;
  logic            [       31:0] crc;
  anf_dec_status_e               status;
  // The check reads the tag's LPN, index and CRC only
  /* verilator lint_off UNUSEDSIGNAL */
  bank_meta_t                    fill_meta;
  /* verilator lint_on UNUSEDSIGNAL */

  // Drain
  drain_state_e                  drain_state;
  // The drain has no use for the convergence flag
  /* verilator lint_off UNUSEDSIGNAL */
  bank_meta_t                    drain_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            [        3:0] row_count;
  logic                          row_read;
  logic            [        2:0] stg_row;
  logic            [  ROW_W-1:0] bank_read_data;

  // Take finished decoders in turn
  always_comb begin
    take_decoder = '0;
    for (int d = DECODERS - 1; d >= 0; d--) begin
      if (dec_finished[d]) begin
        take_decoder = DEC_W'(d);
      end
    end
    for (int d = DECODERS - 1; d >= 0; d--) begin
      if (dec_finished[d] && DEC_W'(d) > last_decoder) begin
        take_decoder = DEC_W'(d);
      end
    end
    take = |dec_finished && !unloading && !seed_load && bank_state[fill_bank] == BANK_EMPTY;
  end

  // Unload a decode that reached its limit as well, for the CRC and tag check
  always_comb begin
    unload_start = '0;
    unload_start[take_decoder] = take;
  end

  // Randomizer, one row of sequence per group
  assign desc_entry = seed_entry;
  assign seed_ppa = anf_ppa_t'(desc.ppa);
  assign seed = {
    1'b1,
    29'd0,
    seed_ppa.slot,
    desc.cw_index,
    seed_ppa.plane,
    seed_ppa.page,
    seed_ppa.block,
    seed_ppa.die
  };

  always_comb begin
    for (int i = 0; i < STATE_W; i++) begin
      rand_skipped[i] = ^(RANDOMIZER_JUMP_1024[i] & seed);
      rand_stepped[i] = ^(RANDOMIZER_JUMP_1024[i] & rand_state);
    end
    for (int i = 0; i < ROW_W; i++) begin
      rand_mask[i] = ^(RANDOMIZER_OUTPUT_1024[i] & rand_state);
    end
  end

  // Unload bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_state     <= {BANKS{BANK_EMPTY}};
      fill_bank      <= 1'b0;
      drain_bank     <= 1'b0;
      unloading      <= 1'b0;
      unload_decoder <= '0;
      last_decoder   <= '0;
      seed_load      <= 1'b0;
      checking       <= 1'b0;
      group_valid    <= 1'b0;
      plain_valid    <= 1'b0;
    end else begin
      seed_load   <= take;
      group_valid <= unloading && unload_valid[unload_decoder];
      plain_valid <= group_valid;
      if (take) begin
        last_decoder          <= take_decoder;
        bank_state[fill_bank] <= BANK_FILLING;
        unloading             <= 1'b1;
        unload_decoder        <= take_decoder;
      end
      checking <= unloading && unload_done[unload_decoder];
      if (checking) begin
        unloading             <= 1'b0;
        bank_state[fill_bank] <= BANK_FULL;
        fill_bank             <= !fill_bank;
      end
      if (drain_state == DR_DONE && done_ready) begin
        bank_state[drain_bank] <= BANK_EMPTY;
        drain_bank             <= !drain_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      seed_entry <= dec_entry[take_decoder];
    end
    if (seed_load) begin
      rand_state <= rand_skipped;
    end else if (group_valid) begin
      rand_state <= rand_stepped;
    end
    group_index <= unload_group[unload_decoder];
    group_data  <= unload_data[unload_decoder];
    plain_group <= group_index;
    plain       <= group_data ^ rand_mask;
  end

  // Metadata of the codeword being filled
  always_ff @(posedge clk) begin
    if (take) begin
      bank_meta[fill_bank].entry      <= dec_entry[take_decoder];
      bank_meta[fill_bank].converged  <= dec_converged[take_decoder];
      bank_meta[fill_bank].iterations <= dec_iterations[take_decoder];
      bank_meta[fill_bank].errors     <= '0;
      bank_meta[fill_bank].status     <= DEC_FAIL;
      bank_meta[fill_bank].tag        <= '0;
    end
    if (seed_load) begin
      bank_meta[fill_bank].desc <= desc;
    end
    if (plain_valid && plain_group == 4'(GROUPS - 1)) begin
      bank_meta[fill_bank].tag <= anf_tag_t'(plain[TAG_BYTES*8-1:0]);
    end
    if (unloading && unload_done[unload_decoder]) begin
      bank_meta[fill_bank].errors <= dec_errors[unload_decoder];
    end
    if (checking) begin
      bank_meta[fill_bank].status <= status;
    end
  end

  anf_crc #(
      .DATA_W(1024)
  ) crc_unit (
      .clk(clk),
      .rst_n(rst_n),
      .valid(plain_valid),
      .first(plain_group == '0),
      .short_word(plain_group == 4'(GROUPS - 1)),
      .data(plain),
      .crc(crc)
  );

  // Check the tag once the CRC has settled, a cycle after the error count
  assign fill_meta = bank_meta[fill_bank];

  // Deliver a data codeword that passes CRC and tag even without a zero syndrome.
  // A parity codeword carries no tag, so it needs the zero syndrome. The LPN of
  // a rebuild peer is unknown, so its CRC alone decides. A GC read learns its
  // LPN from the tag, so only the codeword index is compared.
  always_comb begin
    if (fill_meta.desc.parity) begin
      status = fill_meta.converged ? DEC_OK : DEC_FAIL;
    end else if (crc != fill_meta.tag.crc) begin
      status = fill_meta.converged ? DEC_CRC : DEC_FAIL;
    end else if (!fill_meta.desc.peer && ((fill_meta.desc.rclass != RC_GC
        && fill_meta.tag.lpn != fill_meta.desc.lpn)
        || fill_meta.tag.cw_index != fill_meta.desc.cw_index)) begin
      status = fill_meta.converged ? DEC_TAG : DEC_FAIL;
    end else begin
      status = DEC_OK;
    end
  end

  // Plain rows, two codewords
  anf_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(BANKS * ROWS)
  ) banks (
      .clk       (clk),
      .write     (plain_valid && plain_group != 4'(GROUPS - 1)),
      .write_addr({fill_bank, plain_group[2:0]}),
      .write_data(plain),
      .read      (row_read),
      .read_addr ({drain_bank, row_count[2:0]}),
      .read_data (bank_read_data)
  );

  // Drain the oldest bank, its rows and result or its failure to the pool
  assign drain_meta = bank_meta[drain_bank];
  assign row_read = drain_state == DR_ROWS && row_count != 4'(ROWS)
      && (!stg_wr_valid || stg_wr_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_state  <= DR_IDLE;
      row_count    <= '0;
      stg_wr_valid <= 1'b0;
      result_valid <= 1'b0;
    end else begin
      if (row_read) begin
        row_count    <= row_count + 4'd1;
        stg_wr_valid <= 1'b1;
      end else if (stg_wr_valid && stg_wr_ready) begin
        stg_wr_valid <= 1'b0;
      end
      case (drain_state)
        DR_IDLE: begin
          row_count <= '0;
          if (bank_state[drain_bank] == BANK_FULL) begin
            drain_state <= (drain_meta.status == DEC_OK) ? DR_ROWS : DR_DONE;
          end
        end
        DR_ROWS: begin
          if (row_count == 4'(ROWS) && stg_wr_valid && stg_wr_ready) begin
            drain_state  <= DR_RESULT;
            result_valid <= 1'b1;
          end
        end
        DR_RESULT: begin
          if (result_ready) begin
            result_valid <= 1'b0;
            drain_state  <= DR_DONE;
          end
        end
        DR_DONE: begin
          if (done_ready) begin
            drain_state <= DR_IDLE;
          end
        end
        default: drain_state <= DR_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (row_read) begin
      stg_row <= row_count[2:0];
    end
  end

  assign stg_wr.stg_slot   = drain_meta.desc.stg_slot;
  assign stg_wr.cw_index   = drain_meta.desc.cw_index;
  assign stg_wr.row        = stg_row;
  assign stg_wr.data       = bank_read_data;

  assign result.desc       = drain_meta.desc;
  assign result.status     = drain_meta.status;
  assign result.errors     = drain_meta.errors;
  assign result.iterations = drain_meta.iterations;
  assign result.tag        = drain_meta.tag;

  assign done_valid        = drain_state == DR_DONE;
  assign done_entry        = drain_meta.entry;
  assign done_fail         = drain_meta.status != DEC_OK;
  assign done_status       = drain_meta.status;
  assign done_iterations   = drain_meta.iterations;
  assign done_errors       = drain_meta.errors;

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
  hold_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done_entry
  ) && $stable(
      done_fail
  ));
  one_unload :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(unload_start));
  result_after_rows :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !stg_wr_valid);
  unload_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      unloading && unload_valid[unload_decoder] |-> bank_state[fill_bank] == BANK_FILLING);
`endif

endmodule
