// GC refresh queue

module anf_gc_refresh #(
    parameter int unsigned BLOCKS = 4096
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        clear,
    input  logic [  $clog2(BLOCKS)-1:0] clear_index,
    input  logic                        flag_valid,
    input  logic [  $clog2(BLOCKS)-1:0] flag_block,
    output logic [$clog2(BLOCKS+1)-1:0] count,
    input  logic                        pop,
    output logic [  $clog2(BLOCKS)-1:0] pop_block,
    input  logic                        resolve_valid,
    output logic                        resolve_ready,
    input  logic                        resolve_keep,
    input  logic                        resolve_taken
);

  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned COUNT_W = $clog2(BLOCKS + 1);

  // Ring
  logic [ROW_W-1:0] head;
  logic [ROW_W-1:0] tail;
  logic             ring_write;
  logic [ROW_W-1:0] ring_write_data;
  logic [ROW_W-1:0] ring_read_data;

  // Queued bit per superblock
  logic             flag_a_valid;
  logic [ROW_W-1:0] flag_a_block;
  logic             queued_read_data;
  logic             queued_now;
  logic             queued_write;
  logic [ROW_W-1:0] queued_write_addr;
  logic             queued_write_data;
  logic             queued_last_valid;
  logic [ROW_W-1:0] queued_last_addr;
  logic             queued_last_data;
  logic             flag_push;

  // Superblock taken from the queue and not yet resolved
  logic             pop_q;
  logic             held_valid;
  logic [ROW_W-1:0] held_block;
  logic [ROW_W-1:0] held_block_now;
  logic             held_flag;
  logic             reflag;
  logic             requeue;
  logic             dequeue;

  // Look up the queued bit of a new flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_a_valid <= 1'b0;
      flag_a_block <= '0;
    end else begin
      flag_a_valid <= flag_valid && !clear;
      flag_a_block <= flag_block;
    end
  end

  anf_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(BLOCKS)
  ) u_queued (
      .clk(clk),
      .write(queued_write),
      .write_addr(queued_write_addr),
      .write_data(queued_write_data),
      .read(flag_valid),
      .read_addr(flag_block),
      .read_data(queued_read_data)
  );

  assign queued_now = (queued_last_valid && queued_last_addr == flag_a_block) ? queued_last_data
      : queued_read_data;

  // Queue a superblock that is not queued yet. A flag for the superblock under
  // test is remembered, because its test may have read the flag before it was
  // set. Such a superblock goes back to the queue unless it was taken.
  assign held_block_now = pop_q ? ring_read_data : held_block;
  assign held_flag = flag_a_valid && held_valid && flag_a_block == held_block_now;
  assign flag_push = flag_a_valid && !queued_now;
  assign resolve_ready = !flag_push;
  assign requeue = resolve_valid && resolve_ready && !resolve_taken
      && (resolve_keep || reflag || held_flag);
  assign dequeue = resolve_valid && resolve_ready && !requeue;

  assign ring_write = flag_push || requeue;
  assign ring_write_data = flag_push ? flag_a_block : held_block_now;

  always_comb begin
    queued_write      = flag_push || dequeue;
    queued_write_addr = flag_push ? flag_a_block : held_block_now;
    queued_write_data = flag_push;
    if (clear) begin
      queued_write      = 1'b1;
      queued_write_addr = clear_index;
      queued_write_data = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_last_valid <= 1'b0;
      queued_last_addr  <= '0;
      queued_last_data  <= 1'b0;
    end else begin
      queued_last_valid <= queued_write;
      queued_last_addr  <= queued_write_addr;
      queued_last_data  <= queued_write_data;
    end
  end

  anf_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(BLOCKS)
  ) u_ring (
      .clk(clk),
      .write(ring_write),
      .write_addr(tail),
      .write_data(ring_write_data),
      .read(pop),
      .read_addr(head),
      .read_data(ring_read_data)
  );

  assign pop_block = ring_read_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head       <= '0;
      tail       <= '0;
      count      <= '0;
      pop_q      <= 1'b0;
      held_valid <= 1'b0;
      held_block <= '0;
      reflag     <= 1'b0;
    end else begin
      if (ring_write) begin
        tail <= (32'(tail) == BLOCKS - 1) ? '0 : tail + 1'b1;
      end
      if (pop) begin
        head <= (32'(head) == BLOCKS - 1) ? '0 : head + 1'b1;
      end
      count <= count + COUNT_W'(ring_write) - COUNT_W'(pop);

      pop_q <= pop;
      if (pop_q) begin
        held_block <= ring_read_data;
      end
      if (pop) begin
        held_valid <= 1'b1;
        reflag     <= 1'b0;
      end else if (resolve_valid && resolve_ready) begin
        held_valid <= 1'b0;
        reflag     <= 1'b0;
      end else if (held_flag) begin
        reflag <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ring_write |-> count != COUNT_W'(BLOCKS) || pop);
  pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0 && !held_valid);
  resolve_held :
  assert property (@(posedge clk) disable iff (!rst_n) resolve_valid |-> held_valid && !pop_q);
  resolve_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      resolve_valid && !resolve_ready |=> resolve_valid && $stable(
      {resolve_keep, resolve_taken}
  ));
  no_flag_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !flag_push && !resolve_valid);
`endif

endmodule
