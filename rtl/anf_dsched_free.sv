// Die scheduler free list

module anf_dsched_free #(
    parameter int unsigned DEPTH = 256
) (
    input logic clk,
    input logic rst_n,
    input logic release_valid,
    input logic [$clog2(DEPTH)-1:0] release_id,
    input logic take,
    output logic avail,
    output logic [$clog2(DEPTH)-1:0] id
);

  localparam int unsigned IDX_W = $clog2(DEPTH);

  typedef logic [IDX_W-1:0] idx_t;

  idx_t head;
  logic head_valid;
  logic pending;
  idx_t read_data;
  idx_t now;
  logic now_valid;
  logic push;
  logic pop;
  logic fetch;
  idx_t write_ptr;
  idx_t read_ptr;
  logic [IDX_W:0] unread;
  logic [IDX_W:0] stored;
  logic [IDX_W:0] fresh;

  // Hand out a released id first, then the stored ones, then never-used ids
  assign avail = release_valid || now_valid || fresh != (IDX_W + 1)'(DEPTH);
  assign id = release_valid ? release_id : now_valid ? now : fresh[IDX_W-1:0];

  // Stored ids wait in a FIFO RAM. Its head is read ahead, and a read issued
  // in the cycle the head is taken lands in time for the next allocation.
  assign push = release_valid && !take;
  assign now_valid = head_valid || pending;
  assign now = head_valid ? head : read_data;
  assign pop = take && !release_valid && now_valid;
  assign fetch = unread != '0 && (!now_valid || pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head       <= '0;
      head_valid <= 1'b0;
      pending    <= 1'b0;
      write_ptr  <= '0;
      read_ptr   <= '0;
      unread     <= '0;
      stored     <= '0;
      fresh      <= '0;
    end else begin
      stored     <= stored + (IDX_W + 1)'(push) - (IDX_W + 1)'(pop);
      unread     <= unread + (IDX_W + 1)'(push) - (IDX_W + 1)'(fetch);
      pending    <= fetch;
      head_valid <= now_valid && !pop;
      head       <= now;
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (fetch) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (take && !release_valid && !now_valid) begin
        fresh <= fresh + 1'b1;
      end
    end
  end

  anf_ram_1r1w #(
      .WIDTH(IDX_W),
      .DEPTH(DEPTH)
  ) u_store (
      .clk(clk),
      .write(push),
      .write_addr(write_ptr),
      .write_data(release_id),
      .read(fetch),
      .read_addr(read_ptr),
      .read_data(read_data)
  );

`ifndef SYNTHESIS
  // Check only once a reset has been seen, because a simulation that starts
  // from random flop values may run a few cycles before its first reset. The
  // initial value is for the checks only.
  logic reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  take_available :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) take |-> avail);
  store_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      unread <= stored && stored <= (IDX_W + 1)'(DEPTH));
`endif

endmodule
