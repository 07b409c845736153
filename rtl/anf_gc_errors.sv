// GC refresh flags from level-1 corrections

module anf_gc_errors
  import anf_pkg::*;
#(
    parameter int unsigned BLOCKS = 4096,
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned RECENT = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [ERRCNT_W-1:0] limit,
    input logic forget,
    input logic drop_valid,
    input logic [$clog2(BLOCKS)-1:0] drop_block,
    input logic result_valid,
    output logic result_ready,
    input logic [$clog2(BLOCKS)-1:0] result_block,
    input logic [ERRCNT_W-1:0] result_errors,
    output logic flag_valid,
    input logic flag_ready,
    output logic [$clog2(BLOCKS)-1:0] flag_block,
    output logic flag_live
);

  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic [ERRCNT_W-1:0]            limit_q;
  logic                           enabled_q;
  logic                           held_valid;
  logic [   ROW_W-1:0]            held_block;
  logic [  RECENT-1:0]            recent_valid;
  logic [  RECENT-1:0][ROW_W-1:0] recent_block;
  logic                           seen;
  logic                           push;
  logic                           push_ready;
  logic [ COUNT_W-1:0]            queued;

  // Hold the result port off while the queue and the held result could fill
  // it. The sum only falls between results, so ready never drops while a
  // result waits.
  assign result_ready = 32'(queued) + 32'(held_valid) < DEPTH;

  // Keep results that reach the limit. A limit of zero turns the
  // corrected-bit trigger off.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_q    <= '0;
      enabled_q  <= 1'b0;
      held_valid <= 1'b0;
      held_block <= '0;
    end else begin
      limit_q    <= limit;
      enabled_q  <= limit != '0;
      held_valid <= result_valid && result_ready && enabled_q && result_errors >= limit_q;
      held_block <= result_block;
    end
  end

  // Skip superblocks queued a short while ago
  always_comb begin
    seen = 1'b0;
    for (int i = 0; i < RECENT; i++) begin
      if (recent_valid[i] && recent_block[i] == held_block) begin
        seen = 1'b1;
      end
    end
  end

  assign push = held_valid && !seen;

  // Forget every recent superblock when a read count entry is erased or
  // written, because its flag may have been cleared.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid <= '0;
      recent_block <= '0;
    end else if (forget) begin
      recent_valid <= '0;
    end else if (push) begin
      recent_valid <= {recent_valid[RECENT-2:0], 1'b1};
      recent_block <= {recent_block[RECENT-2:0], held_block};
    end
  end

  // Queue the flags
  anf_gc_flags #(
      .BLOCKS(BLOCKS),
      .DEPTH (DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .drop_valid(drop_valid),
      .drop_block(drop_block),
      .in_valid(push),
      .in_ready(push_ready),
      .in_block(held_block),
      .out_valid(flag_valid),
      .out_ready(flag_ready),
      .out_block(flag_block),
      .out_live(flag_live),
      .count(queued)
  );

`ifndef SYNTHESIS
  no_lost_flag :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);
  flag_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      flag_valid && !flag_ready |=> flag_valid && $stable(
      flag_block
  ));
  ready_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_ready && !(result_valid && result_ready) |=> result_ready);
`endif

endmodule
