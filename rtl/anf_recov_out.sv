// Recovery output: de-randomize, check and deliver

module anf_recov_out
  import anf_pkg::*;
  import anf_recov_pkg::*;
#(
    parameter int unsigned CONTEXT_W = 3
) (
    input logic clk,
    input logic rst_n,

    // Codeword in decode, in decoder order
    input  logic           job_valid,
    input  anf_recov_job_t job,
    input  anf_cw_desc_t   job_desc,
    output logic           job_done,

    // Decoder
    input  logic        ms_valid,
    output logic        ms_ready,
    input  anf_ms_out_t ms,

    // Staging
    output logic           stg_wr_valid,
    input  logic           stg_wr_ready,
    output anf_stg_wr_t    stg_wr,
    output logic           result_valid,
    input  logic           result_ready,
    output anf_cw_result_t result,

    // Outcome
    output logic                 step_fail_valid,
    input  logic                 step_fail_ready,
    output logic [  RECOV_W-1:0] step_fail_context,
    output logic                 free_valid,
    output logic [CONTEXT_W-1:0] free_context,
    output logic                 level2_success,
    output logic                 sweep_success,
    output logic                 soft_success,
    output logic                 refresh_flag_valid,
    output logic [  BLOCK_W-1:0] refresh_flag
);

  localparam int unsigned BEATS_PER_ROW = STG_ROW_W / MS_BEAT_W;
  localparam int unsigned DATA_BEATS = STG_ROWS_PER_CW * BEATS_PER_ROW;
  localparam int unsigned BEAT_W = $clog2(MS_OUT_BEATS + 1);
  localparam int unsigned ROW_W = $clog2(STG_ROWS_PER_CW);
  localparam int unsigned PART_W = $clog2(BEATS_PER_ROW);
  localparam int unsigned CRC_LATENCY = 3;
  localparam int unsigned TAG_W = TAG_BYTES * 8;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_LOAD,
    OUT_BEATS,
    OUT_CHECK,
    OUT_DECIDE,
    OUT_ROWS,
    OUT_RESULT,
    OUT_NEXT
  } out_state_e;

  out_state_e                                        state;
  anf_cw_desc_t                                      desc;
  logic            [                    RECOV_W-1:0] context_id;
  anf_recov_job_e                                    kind;
  logic                                              last;
  logic            [                     BEAT_W-1:0] beat;
  logic            [                            1:0] check_count;
  logic                                              converged;
  logic            [                            4:0] iterations;
  logic            [                   ERRCNT_W-1:0] errors;
  anf_tag_t                                          tag;
  logic            [                           31:0] crc_value;
  anf_dec_status_e                                   status;
  logic                                              result_done;
  logic                                              delivered;

  // Data path
  anf_ppa_t                                          ppa;
  logic            [                           63:0] seed;
  logic            [                  MS_BEAT_W-1:0] mask;
  logic            [                  MS_BEAT_W-1:0] plain;
  logic                                              take;
  logic                                              data_beat;
  logic            [                           31:0] crc;
  logic            [(BEATS_PER_ROW-1)*MS_BEAT_W-1:0] row_parts;
  logic                                              row_write;
  logic            [                      ROW_W-1:0] row_write_addr;
  logic            [                  STG_ROW_W-1:0] row_write_data;

  // Row read-out
  logic                                              row_read;
  logic            [                      ROW_W-1:0] row_read_addr;
  logic            [                  STG_ROW_W-1:0] row_read_data;
  logic                                              row_pending;
  logic            [                      ROW_W-1:0] row_pending_index;
  logic            [                        ROW_W:0] rows_read;
  logic                                              row_load;
  logic                                              rows_done;

  assign ppa = anf_ppa_t'(desc.ppa);
  assign seed = {1'b1, 29'd0, ppa.slot, desc.cw_index, ppa.plane, ppa.page, ppa.block, ppa.die};
  assign plain = ms.data ^ mask;
  assign ms_ready = state == OUT_BEATS;
  assign take = ms_valid && ms_ready;
  assign data_beat = beat < BEAT_W'(DATA_BEATS);

  anf_ldpc_rand randomizer (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (state == OUT_LOAD),
      .seed   (seed),
      .advance(take),
      .mask   (mask)
  );

  anf_crc #(
      .DATA_W(256),
      .INPUT_REG(1'b1)
  ) crc_unit (
      .clk(clk),
      .rst_n(rst_n),
      .valid(take),
      .first(beat == '0),
      .short_word(!data_beat),
      .data(plain),
      .crc(crc)
  );

  // Collect whole rows of user data
  assign row_write = take && data_beat && beat[PART_W-1:0] == PART_W'(BEATS_PER_ROW - 1);
  assign row_write_addr = beat[PART_W+:ROW_W];
  assign row_write_data = {plain, row_parts};

  always_ff @(posedge clk) begin
    if (take && data_beat) begin
      row_parts <= {plain, row_parts[(BEATS_PER_ROW-1)*MS_BEAT_W-1:MS_BEAT_W]};
    end
  end

  anf_ram_1r1w #(
      .WIDTH(STG_ROW_W),
      .DEPTH(STG_ROWS_PER_CW)
  ) rows (
      .clk       (clk),
      .write     (row_write),
      .write_addr(row_write_addr),
      .write_data(row_write_data),
      .read      (row_read),
      .read_addr (row_read_addr),
      .read_data (row_read_data)
  );

  // Judge the decode once the CRC has settled. A data codeword that passes CRC and
  // tag is delivered even at the iteration limit, a parity codeword needs a zero syndrome.
  // A rebuild peer has no known LPN, so its tag is not compared. A GC read
  // learns its LPN from the tag, so only the codeword index is compared.
  always_comb begin
    if (desc.parity) begin
      status = converged ? DEC_OK : DEC_FAIL;
    end else if (crc_value != tag.crc) begin
      status = converged ? DEC_CRC : DEC_FAIL;
    end else if (kind != JOB_PEER && ((desc.rclass != RC_GC && tag.lpn != desc.lpn)
        || tag.cw_index != desc.cw_index)) begin
      status = converged ? DEC_TAG : DEC_FAIL;
    end else begin
      status = DEC_OK;
    end
  end

  // Step through one codeword
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= OUT_IDLE;
      beat        <= '0;
      check_count <= '0;
    end else begin
      case (state)
        OUT_IDLE: begin
          if (job_valid) begin
            state <= (job.kind == JOB_FAIL) ? OUT_RESULT : OUT_LOAD;
          end
        end
        OUT_LOAD: begin
          beat  <= '0;
          state <= OUT_BEATS;
        end
        OUT_BEATS: begin
          if (take) begin
            beat <= beat + 1'b1;
            if (ms.last) begin
              check_count <= '0;
              state       <= OUT_CHECK;
            end
          end
        end
        OUT_CHECK: begin
          check_count <= check_count + 1'b1;
          if (check_count == 2'(CRC_LATENCY - 1)) begin
            state <= OUT_DECIDE;
          end
        end
        OUT_DECIDE: begin
          if (status == DEC_OK) begin
            state <= OUT_ROWS;
          end else if (last || kind == JOB_PEER) begin
            state <= OUT_RESULT;
          end else begin
            state <= OUT_NEXT;
          end
        end
        OUT_ROWS: begin
          if (rows_done) begin
            state <= OUT_RESULT;
          end
        end
        OUT_RESULT: begin
          if (result_valid && result_ready) begin
            state <= OUT_IDLE;
          end
        end
        OUT_NEXT: begin
          if (step_fail_ready) begin
            state <= OUT_IDLE;
          end
        end
        default: state <= OUT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == OUT_IDLE && job_valid) begin
      desc       <= job_desc;
      context_id <= job.context_id;
      kind       <= job.kind;
      last       <= job.last;
      converged  <= 1'b0;
      iterations <= '0;
      errors     <= '0;
      tag        <= '0;
    end
    if (take && ms.last) begin
      converged  <= ms.converged;
      iterations <= ms.iterations;
      errors     <= ms.errors;
      tag        <= anf_tag_t'(plain[TAG_W-1:0]);
    end
    if (state == OUT_CHECK && check_count == 2'(CRC_LATENCY - 1)) begin
      crc_value <= crc;
    end
  end

  // Read the rows out, one per cycle while staging takes them
  assign row_load = row_pending && (!stg_wr_valid || stg_wr_ready);
  assign row_read = state == OUT_ROWS && rows_read != (ROW_W + 1)'(STG_ROWS_PER_CW)
      && (!row_pending || row_load);
  assign row_read_addr = rows_read[ROW_W-1:0];
  assign rows_done = rows_read == (ROW_W + 1)'(STG_ROWS_PER_CW) && !row_pending && !stg_wr_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_read    <= '0;
      row_pending  <= 1'b0;
      stg_wr_valid <= 1'b0;
    end else begin
      if (stg_wr_valid && stg_wr_ready) begin
        stg_wr_valid <= 1'b0;
      end
      if (row_load) begin
        stg_wr_valid <= 1'b1;
      end
      if (row_read) begin
        rows_read   <= rows_read + 1'b1;
        row_pending <= 1'b1;
      end else if (row_load) begin
        row_pending <= 1'b0;
      end
      if (state == OUT_DECIDE) begin
        rows_read <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_read) begin
      row_pending_index <= row_read_addr;
    end
    if (row_load) begin
      stg_wr.stg_slot <= desc.stg_slot;
      stg_wr.cw_index <= desc.cw_index;
      stg_wr.row      <= row_pending_index;
      stg_wr.data     <= row_read_data;
    end
  end

  // Post the result after the rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else if (result_valid && result_ready) begin
      result_valid <= 1'b0;
    end else if (state == OUT_DECIDE && status != DEC_OK && (last || kind == JOB_PEER)) begin
      result_valid <= 1'b1;
    end else if (state == OUT_ROWS && rows_done) begin
      result_valid <= 1'b1;
    end else if (state == OUT_IDLE && job_valid && job.kind == JOB_FAIL) begin
      result_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == OUT_DECIDE) begin
      result.desc       <= desc;
      result.status     <= status;
      result.errors     <= errors;
      result.iterations <= iterations;
      result.tag        <= tag;
    end
    if (state == OUT_IDLE && job_valid && job.kind == JOB_FAIL) begin
      result.desc       <= job_desc;
      result.status     <= DEC_FAIL;
      result.errors     <= '0;
      result.iterations <= '0;
      result.tag        <= '0;
    end
  end

  // Hand a failed step back to the ladder without a result
  assign step_fail_valid = state == OUT_NEXT;
  assign step_fail_context = context_id;
  assign result_done = result_valid && result_ready;
  assign job_done = result_done || (step_fail_valid && step_fail_ready);
  assign delivered = result_done && result.status == DEC_OK;

  // Free the context with its result, a peer result leaves it to the rebuild
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid         <= 1'b0;
      level2_success     <= 1'b0;
      sweep_success      <= 1'b0;
      soft_success       <= 1'b0;
      refresh_flag_valid <= 1'b0;
    end else begin
      free_valid         <= result_done && kind != JOB_PEER;
      level2_success     <= delivered && kind == JOB_LEVEL2;
      sweep_success      <= delivered && kind == JOB_SWEEP;
      soft_success       <= delivered && kind == JOB_SOFT;
      refresh_flag_valid <= result_done && kind != JOB_PEER;
    end
  end

  always_ff @(posedge clk) begin
    if (result_done) begin
      free_context <= context_id[CONTEXT_W-1:0];
      refresh_flag <= ppa.block;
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
  last_beat_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> ms.last == (beat == BEAT_W'(MS_OUT_BEATS - 1)));
  job_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != OUT_IDLE |-> job_valid && job.context_id == context_id);
  rows_before_result :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> !stg_wr_valid);
`endif

endmodule
