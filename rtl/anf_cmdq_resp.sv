// Command completion and responses

module anf_cmdq_resp
  import anf_pkg::*;
#(
    parameter int unsigned SLOTS = 1024,
    parameter type rsp_t = anf_rsp_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // Accepted commands
    input  logic                               intake_valid,
    input  logic                               intake_slotted,
    input  logic                               intake_counted,
    input  logic                               intake_flush,
    input  logic           [$clog2(SLOTS)-1:0] intake_slot,
    input  logic           [     FE_TAG_W-1:0] intake_tag,
    output logic                               flush_space,
    // Lookup results
    input  logic                               lookup_valid,
    input  logic           [$clog2(SLOTS)-1:0] lookup_slot,
    input  logic                               lookup_held,
    input  logic           [      EPOCH_W-1:0] lookup_epoch,
    // Write and trim completions, never held
    input  logic                               finish_valid,
    input  logic           [$clog2(SLOTS)-1:0] finish_slot,
    input  anf_status_e                        finish_status,
    // Read completions
    input  logic                               read_done_valid,
    output logic                               read_done_ready,
    input  anf_read_done_t                     read_done,
    // Commands answered at the apply stage
    input  logic                               invalid_valid,
    output logic                               invalid_ready,
    input  logic           [     FE_TAG_W-1:0] invalid_tag,
    input  logic                               flush_sent,
    // Freed slots
    output logic                               free_valid,
    output logic           [$clog2(SLOTS)-1:0] free_slot,
    // Response port
    output logic                               rsp_valid,
    input  logic                               rsp_ready,
    output rsp_t                               rsp,
    output logic           [       EPOCHS-1:0] epoch_busy
);

  localparam int unsigned SLOT_INDEX_W = $clog2(SLOTS);
  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned GEN_W = 3;
  localparam int unsigned GENS = 1 << GEN_W;
  localparam int unsigned FLUSH_DEPTH = GENS - 2;
  localparam int unsigned INVALID_DEPTH = 4;
  localparam int unsigned FLUSH_COUNT_W = $clog2(FLUSH_DEPTH + 1);

  typedef struct packed {
    logic [FE_TAG_W-1:0] tag;
    logic [GEN_W-1:0]    gen;
  } tag_entry_t;

  typedef struct packed {
    logic               held;
    logic [EPOCH_W-1:0] epoch;
  } epoch_entry_t;

  typedef struct packed {
    logic [FE_TAG_W-1:0] tag;
    anf_status_e         status;
  } response_t;

  // Completion stage
  logic                             complete;
  logic         [ SLOT_INDEX_W-1:0] complete_slot;
  logic                             complete_q;
  logic                             complete_read_q;
  anf_status_e                      complete_status_q;
  logic         [ SLOT_INDEX_W-1:0] complete_slot_q;
  tag_entry_t                       tag_data;
  epoch_entry_t                     epoch_data;

  // Flush tracking
  logic         [        GEN_W-1:0] gen_current;
  logic         [      COUNT_W-1:0] gen_pending        [  GENS];
  logic         [FLUSH_COUNT_W-1:0] flushes_sent;
  logic                             flush_head_valid;
  tag_entry_t                       flush_head;
  logic                             flush_done;
  logic                             flush_in_ready;
  logic         [FLUSH_COUNT_W-1:0] flush_count;

  // Epochs
  logic         [       EPOCHS-1:0] epoch_take;
  logic         [       EPOCHS-1:0] epoch_drop;
  logic         [         GENS-1:0] gen_take;
  logic         [         GENS-1:0] gen_drop;
  logic         [      COUNT_W-1:0] epoch_reads        [EPOCHS];
  logic         [      COUNT_W-1:0] epoch_taken        [EPOCHS];
  logic         [      COUNT_W-1:0] epoch_dropped      [EPOCHS];

  // Response queue
  logic                             invalid_head_valid;
  logic                             invalid_head_ready;
  logic         [     FE_TAG_W-1:0] invalid_head;
  logic                             response_valid;
  logic                             response_ready;
  response_t                        response;
  response_t                        response_out;

  // Write completions first, because the retire stage never waits
  assign complete = finish_valid || read_done_valid;
  assign complete_slot = finish_valid ? finish_slot : read_done.slot[SLOT_INDEX_W-1:0];
  assign read_done_ready = !finish_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q        <= 1'b0;
      complete_read_q   <= 1'b0;
      complete_status_q <= ST_OK;
      complete_slot_q   <= '0;
    end else begin
      complete_q        <= complete;
      complete_read_q   <= !finish_valid;
      complete_status_q <= finish_valid ? finish_status : read_done.status;
      complete_slot_q   <= complete_slot;
    end
  end

  assign free_valid = complete_q;
  assign free_slot  = complete_slot_q;

  anf_ram_1r1w #(
      .WIDTH($bits(tag_entry_t)),
      .DEPTH(SLOTS)
  ) u_tag (
      .clk(clk),
      .write(intake_valid && intake_slotted),
      .write_addr(intake_slot),
      .write_data({intake_tag, gen_current}),
      .read(complete),
      .read_addr(complete_slot),
      .read_data(tag_data)
  );

  anf_ram_1r1w #(
      .WIDTH($bits(epoch_entry_t)),
      .DEPTH(SLOTS)
  ) u_epoch (
      .clk(clk),
      .write(lookup_valid),
      .write_addr(lookup_slot),
      .write_data({lookup_held, lookup_epoch}),
      .read(complete),
      .read_addr(complete_slot),
      .read_data(epoch_data)
  );

  // Count reads holding a PPA per epoch with separate take and drop counters,
  // so that the late lookup result only enables an incrementer
  always_comb begin
    for (int e = 0; e < EPOCHS; e++) begin
      epoch_take[e] = lookup_valid && lookup_held && lookup_epoch == EPOCH_W'(e);
      epoch_drop[e] = complete_q && complete_read_q && epoch_data.held
          && epoch_data.epoch == EPOCH_W'(e);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < EPOCHS; e++) begin
        epoch_taken[e]   <= '0;
        epoch_dropped[e] <= '0;
      end
    end else begin
      for (int e = 0; e < EPOCHS; e++) begin
        if (epoch_take[e]) begin
          epoch_taken[e] <= epoch_taken[e] + 1'b1;
        end
        if (epoch_drop[e]) begin
          epoch_dropped[e] <= epoch_dropped[e] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < EPOCHS; e++) begin
      epoch_reads[e] = epoch_taken[e] - epoch_dropped[e];
      epoch_busy[e]  = epoch_taken[e] != epoch_dropped[e];
    end
  end

  // Count writes and trims per flush generation
  always_comb begin
    for (int g = 0; g < GENS; g++) begin
      gen_take[g] = intake_valid && intake_counted && gen_current == GEN_W'(g);
      gen_drop[g] = complete_q && !complete_read_q && tag_data.gen == GEN_W'(g);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_current  <= '0;
      flushes_sent <= '0;
      for (int g = 0; g < GENS; g++) begin
        gen_pending[g] <= '0;
      end
    end else begin
      for (int g = 0; g < GENS; g++) begin
        if (gen_take[g] && !gen_drop[g]) begin
          gen_pending[g] <= gen_pending[g] + 1'b1;
        end else if (gen_drop[g] && !gen_take[g]) begin
          gen_pending[g] <= gen_pending[g] - 1'b1;
        end
      end
      if (intake_valid && intake_flush) begin
        gen_current <= gen_current + 1'b1;
      end
      flushes_sent <= flushes_sent + FLUSH_COUNT_W'(flush_sent) - FLUSH_COUNT_W'(flush_done);
    end
  end

  // Hold one generation per waiting flush
  anf_fifo #(
      .T(tag_entry_t),
      .DEPTH(FLUSH_DEPTH)
  ) u_flush (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(intake_valid && intake_flush),
      .in_ready(flush_in_ready),
      .in_data({intake_tag, gen_current}),
      .out_valid(flush_head_valid),
      .out_ready(flush_done),
      .out_data(flush_head),
      .count(flush_count)
  );

  // Leave room for a FLUSH accepted in the previous cycle
  assign flush_space = flush_count + FLUSH_COUNT_W'(intake_valid && intake_flush)
      < FLUSH_COUNT_W'(FLUSH_DEPTH);

  // A flush answers once its padding request is out and its writes have answered
  assign flush_done = flush_head_valid && flushes_sent != '0
      && gen_pending[flush_head.gen] == '0 && !complete_q;

  // Queue INVALID answers so the apply stage rarely waits for the response port
  anf_fifo #(
      .T(logic [FE_TAG_W-1:0]),
      .DEPTH(INVALID_DEPTH)
  ) u_invalid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(invalid_valid),
      .in_ready(invalid_ready),
      .in_data(invalid_tag),
      .out_valid(invalid_head_valid),
      .out_ready(invalid_head_ready),
      .out_data(invalid_head),
      // Occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign invalid_head_ready = !complete_q && !flush_done;

  // Queue responses, room for every command in flight
  always_comb begin
    response_valid = 1'b1;
    response = '0;
    if (complete_q) begin
      response.tag = tag_data.tag;
      response.status = complete_status_q;
    end else if (flush_done) begin
      response.tag = flush_head.tag;
      response.status = ST_OK;
    end else if (invalid_head_valid) begin
      response.tag = invalid_head;
      response.status = ST_INVALID;
    end else begin
      response_valid = 1'b0;
    end
  end

  anf_cmdq_ramq #(
      .T(response_t),
      .DEPTH(SLOTS)
  ) u_response (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(response_valid),
      .in_ready(response_ready),
      .in_data(response),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data(response_out)
  );

  always_comb begin
    rsp = '0;
    rsp.tag = response_out.tag;
    rsp.status = response_out.status;
  end

`ifndef SYNTHESIS
  response_room :
  assert property (@(posedge clk) disable iff (!rst_n) response_valid |-> response_ready);
  flush_room :
  assert property (@(posedge clk) disable iff (!rst_n) intake_valid && intake_flush |-> flush_in_ready);
  no_flush_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) flush_done |-> flushes_sent != '0);
  complete_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete_q && !complete_read_q |-> gen_pending[tag_data.gen] != '0);
  epoch_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete_q && complete_read_q && epoch_data.held |-> epoch_reads[epoch_data.epoch] != '0);
`endif

endmodule
