// Program job ids

module anf_alloc_ids
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    output logic filled,
    input logic done_free_valid,
    input logic [JOB_W-1:0] done_free_job,
    input logic [STREAMS-1:0] realloc_free_valid,
    output logic [STREAMS-1:0] realloc_free_ready,
    input logic [STREAMS-1:0][JOB_W-1:0] realloc_free_job,
    output logic free_valid,
    output logic [JOB_W-1:0] free_job,
    output logic [STREAMS-1:0] spare_valid,
    output logic [STREAMS-1:0][JOB_W-1:0] spare_id,
    input logic [STREAMS-1:0] spare_take
);

  localparam int unsigned JOBS = CFG.prog_jobs;
  localparam int unsigned JOB_IDX_W = $clog2(JOBS);

  logic [     JOB_IDX_W-1:0] fill_index;
  logic                      push;
  logic                      push_ready;
  logic [         JOB_W-1:0] push_data;
  logic                      out_valid;
  logic                      out_ready;
  logic [         JOB_W-1:0] out_id;
  logic [$clog2(JOBS+1)-1:0] count;
  logic                      spare_turn;
  logic                      spare_pick;
  logic [          JOBS-1:0] busy;

  // Fill the id list after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled     <= 1'b0;
      fill_index <= '0;
    end else if (!filled) begin
      fill_index <= fill_index + 1'b1;
      if (fill_index == JOB_IDX_W'(JOBS - 1)) begin
        filled <= 1'b1;
      end
    end
  end

  // Free ids, completion first
  assign free_valid = done_free_valid || |realloc_free_valid;
  assign free_job = done_free_valid ? done_free_job
      : realloc_free_valid[STREAM_HOST] ? realloc_free_job[STREAM_HOST]
      : realloc_free_job[STREAM_GC];
  assign realloc_free_ready[STREAM_HOST] = !done_free_valid;
  assign realloc_free_ready[STREAM_GC] = !done_free_valid && !realloc_free_valid[STREAM_HOST];

  assign push = !filled || free_valid;
  assign push_data = filled ? free_job : JOB_W'(fill_index);

  anf_fifo #(
      .T(logic [JOB_W-1:0]),
      .DEPTH(JOBS)
  ) u_ids (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(push),
      .in_ready(push_ready),
      .in_data(push_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_id),
      .count(count)
  );

  // Keep one spare id per stream
  assign spare_pick = (!spare_valid[STREAM_HOST] && !spare_valid[STREAM_GC]) ? spare_turn
      : !spare_valid[STREAM_GC];
  assign out_ready = enable && !(&spare_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid <= '0;
      spare_id    <= '0;
      spare_turn  <= 1'b0;
      busy        <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (spare_take[s]) begin
          spare_valid[s] <= 1'b0;
        end
      end
      if (out_valid && out_ready) begin
        spare_valid[spare_pick]  <= 1'b1;
        spare_id[spare_pick]     <= out_id;
        spare_turn               <= ~spare_turn;
        busy[JOB_IDX_W'(out_id)] <= 1'b1;
      end
      if (free_valid) begin
        busy[JOB_IDX_W'(free_job)] <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  id_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_ready |-> !busy[JOB_IDX_W'(out_id)]);
  free_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> busy[JOB_IDX_W'(free_job)]);
  ids_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) filled |-> 32'(count) + $countones(
      busy
  ) == JOBS);
  id_list_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);
`endif

endmodule
