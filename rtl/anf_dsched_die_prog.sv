// Die context programs and erases

module anf_dsched_die_prog
  import anf_pkg::*;
  import anf_dsched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [DIE_W-1:0] die_id,
    input anf_dsched_state_e state,
    input anf_dsched_kind_e kind,
    input logic failed,
    input logic dead,
    input logic take_prog,
    input logic drop_start,
    input logic busy_over,
    input logic suspend_go,
    input logic svc_ready,
    input logic rsp_valid,
    // Only the payload is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_dsched_svc_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cmd_ready,
    input logic done_valid,
    input logic done_status,
    output anf_dsched_state_e next_state,
    output logic holding,
    output logic [6:0] cw,
    output logic [BLOCK_W-1:0] block,
    output logic [PAGE_W-1:0] page_base,
    output logic prog_fail,
    output logic erase_fail,
    output logic start_valid,
    input logic start_ready,
    output anf_job_ref_t start,
    output logic job_done_valid,
    input logic job_done_ready,
    output anf_job_done_t job_done,
    output logic erase_done_valid,
    input logic erase_done_ready,
    output anf_erase_done_t erase_done
);

  localparam int unsigned CW_W = 7;
  localparam logic [CW_W-1:0] CW_LAST = CW_W'(CW_PER_DIE_WL - 1);
  localparam int unsigned STREAMS = 2;

  // The die stays with the pool. A parity job popped with ready clear is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  anf_prog_job_t                             prog_rsp;
  anf_erase_job_t                            erase_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [  JOB_W-1:0]              job;
  logic           [   WL_W-1:0]              wordline;
  logic                                      status_fail;
  logic                                      page_done;
  logic                                      status_taken;
  logic                                      prog_drop;
  anf_stream_e                               stream;
  logic                                      skip;
  logic                                      report_taken;
  logic                                      failed_here;
  logic           [STREAMS-1:0]              failed_valid;
  logic           [STREAMS-1:0][BLOCK_W-1:0] failed_block;

  assign prog_rsp = anf_prog_job_t'(rsp.payload[$bits(anf_prog_job_t)-1:0]);
  assign erase_rsp = anf_erase_job_t'(rsp.payload[$bits(anf_erase_job_t)-1:0]);
  assign page_done = cw[3:0] == 4'hF;
  assign status_taken = state == DIE_STATUS_DONE && done_valid;
  assign prog_drop = prog_rsp.kind == JOB_PARITY && !prog_rsp.ready;
  assign report_taken = state == DIE_REPORT && kind == KIND_PROG && job_done_ready;
  assign failed_here = !prog_drop && failed_valid[prog_rsp.stream]
      && failed_block[prog_rsp.stream] == prog_rsp.block;

  // Next state of the program, erase and status states
  always_comb begin
    next_state = state;
    unique case (state)
      DIE_PROG_POP: if (svc_ready) next_state = DIE_PROG_POP_WAIT;
      DIE_PROG_POP_WAIT: if (rsp_valid) next_state = prog_drop ? DIE_REPORT : DIE_PROG_START;
      DIE_PROG_START: if (start_ready) next_state = (skip || dead) ? DIE_DROP_CMD : DIE_PROG_CMD;
      DIE_PROG_CMD: if (cmd_ready) next_state = DIE_PROG_DONE;
      DIE_PROG_DONE: begin
        if (done_valid) begin
          next_state = page_done ? DIE_PROG_BUSY : DIE_PROG_CMD;
        end
      end
      DIE_PROG_BUSY: begin
        if (busy_over) begin
          next_state = (cw == CW_LAST) ? DIE_STATUS_CMD : DIE_PROG_CMD;
        end else if (cw == CW_LAST && suspend_go) begin
          next_state = DIE_SUSPEND_CMD;
        end
      end
      DIE_DROP_CMD: if (cmd_ready) next_state = DIE_DROP_DONE;
      DIE_DROP_DONE: begin
        if (done_valid) begin
          next_state = (cw == CW_LAST) ? DIE_REPORT : DIE_DROP_CMD;
        end
      end
      DIE_ERASE_POP: if (svc_ready) next_state = DIE_ERASE_POP_WAIT;
      DIE_ERASE_POP_WAIT: if (rsp_valid) next_state = dead ? DIE_REPORT : DIE_ERASE_CMD;
      DIE_ERASE_CMD: if (cmd_ready) next_state = DIE_ERASE_DONE;
      DIE_ERASE_DONE: if (done_valid) next_state = DIE_ERASE_BUSY;
      DIE_ERASE_BUSY: begin
        if (busy_over) begin
          next_state = DIE_STATUS_CMD;
        end else if (suspend_go) begin
          next_state = DIE_SUSPEND_CMD;
        end
      end
      DIE_STATUS_CMD: if (cmd_ready) next_state = DIE_STATUS_DONE;
      DIE_STATUS_DONE: if (done_valid) next_state = DIE_REPORT;
      DIE_REPORT: begin
        if ((kind == KIND_PROG && job_done_ready) || (kind != KIND_PROG && erase_done_ready)) begin
          next_state = DIE_IDLE;
        end
      end
      default: next_state = DIE_IDLE;
    endcase
  end

  // Job, codeword count and data-in turn
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding     <= 1'b0;
      cw          <= '0;
      job         <= '0;
      block       <= '0;
      wordline    <= '0;
      page_base   <= '0;
      status_fail <= 1'b0;
      stream      <= STREAM_HOST;
      skip        <= 1'b0;
    end else begin
      if (take_prog) begin
        holding <= 1'b1;
      end
      if (drop_start) begin
        cw <= cw + 1'b1;
      end
      unique case (state)
        DIE_IDLE:       status_fail <= 1'b0;
        DIE_PROG_POP_WAIT: begin
          if (rsp_valid) begin
            job      <= prog_rsp.job;
            block    <= prog_rsp.block;
            wordline <= prog_rsp.wordline;
            stream   <= prog_rsp.stream;
            skip     <= failed_here;
            cw       <= '0;
            if (prog_drop) begin
              holding <= 1'b0;
            end
          end
        end
        DIE_PROG_START: page_base <= {wordline, 1'b0} + PAGE_W'(wordline);
        DIE_PROG_DONE: begin
          if (done_valid) begin
            if (cw == CW_LAST) begin
              holding <= 1'b0;
            end
            if (!page_done) begin
              cw <= cw + 1'b1;
            end
          end
        end
        DIE_PROG_BUSY: begin
          if (busy_over) begin
            cw <= cw + 1'b1;
          end
        end

        // Take the codewords that the encoder still sends for a job that timed
        // out in data in or that is not programmed, keeping the data-in turn
        // until the last one
        DIE_DROP_DONE: begin
          if (done_valid) begin
            if (cw == CW_LAST) begin
              holding <= 1'b0;
            end else begin
              cw <= cw + 1'b1;
            end
          end
        end
        DIE_ERASE_POP_WAIT: begin
          if (rsp_valid) begin
            block <= erase_rsp.block;
          end
        end
        DIE_STATUS_DONE: begin
          if (done_valid) begin
            status_fail <= done_status;
          end
        end
        default: ;
      endcase
    end
  end

  // Remember the last failed block of each stream. Later jobs of that block are
  // encoded and reported failed without a program, so the allocator XORs them
  // out and writes their slots again elsewhere. A stream leaves a block for
  // good once one of its jobs on another block is popped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed_valid <= '0;
      failed_block <= '0;
    end else begin
      if (state == DIE_PROG_POP_WAIT && rsp_valid && !prog_drop
          && prog_rsp.block != failed_block[prog_rsp.stream]) begin
        failed_valid[prog_rsp.stream] <= 1'b0;
      end
      if (report_taken && !job_done.pass) begin
        failed_valid[stream] <= 1'b1;
        failed_block[stream] <= block;
      end
    end
  end

  assign prog_fail = status_taken && done_status && kind == KIND_PROG;
  assign erase_fail = status_taken && done_status && kind == KIND_ERASE;

  // Start and results toward the allocator
  assign start_valid = state == DIE_PROG_START;
  assign start.job = job;

  assign job_done_valid = state == DIE_REPORT && kind == KIND_PROG;
  assign job_done.job = job;
  assign job_done.pass = !failed && !status_fail && !skip;
  assign job_done.timeout = failed;
  assign erase_done_valid = state == DIE_REPORT && kind == KIND_ERASE;
  assign erase_done.die = die_id;
  assign erase_done.block = block;
  assign erase_done.pass = !failed && !status_fail;

`ifndef SYNTHESIS
  cw_in_wordline :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {DIE_PROG_CMD, DIE_PROG_DONE, DIE_DROP_CMD, DIE_DROP_DONE} |-> cw <= CW_LAST);
  skip_without_program :
  assert property (@(posedge clk) disable iff (!rst_n)
      skip && kind == KIND_PROG |-> !(state inside {DIE_PROG_CMD, DIE_PROG_BUSY, DIE_STATUS_CMD}));
  job_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done_valid && !job_done_ready |=> job_done_valid && $stable(
      job_done
  ));
  erase_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      erase_done_valid && !erase_done_ready |=> erase_done_valid && $stable(
      erase_done
  ));
`endif

endmodule
