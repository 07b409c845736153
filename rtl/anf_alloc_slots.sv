// Slot descriptor table

module anf_alloc_slots
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic [STREAMS-1:0] wr_valid,
    output logic [STREAMS-1:0] wr_grant,
    input logic [STREAMS-1:0][JOB_W-1:0] wr_job,
    input logic [STREAMS-1:0][INDEX_W-1:0] wr_index,
    input anf_alloc_req_t [STREAMS-1:0] wr_data,
    input logic fetch_rd_valid,
    output logic fetch_rd_grant,
    input logic [$clog2(CFG.prog_jobs*SLOTS_PER_DIE_WL)-1:0] fetch_rd_addr,
    input logic done_rd_valid,
    output logic done_rd_grant,
    input logic [$clog2(CFG.prog_jobs*SLOTS_PER_DIE_WL)-1:0] done_rd_addr,
    input logic [STREAMS-1:0] realloc_rd_valid,
    output logic [STREAMS-1:0] realloc_rd_grant,
    input logic [STREAMS-1:0][$clog2(CFG.prog_jobs*SLOTS_PER_DIE_WL)-1:0] realloc_rd_addr,
    output anf_alloc_req_t read_data
);

  localparam int unsigned JOBS = CFG.prog_jobs;
  localparam int unsigned JOB_IDX_W = $clog2(JOBS);
  localparam int unsigned SLOT_ADDR_W = $clog2(JOBS * SLOTS_PER_DIE_WL);
  localparam int unsigned READERS = 2 + STREAMS;
  localparam int unsigned READER_W = $clog2(READERS);
  localparam int unsigned RD_FETCH = 0;
  localparam int unsigned RD_DONE = 1;
  localparam int unsigned RD_REALLOC = 2;

  logic                             wr_turn;
  logic                             wr_pick;
  logic                             write;
  logic           [SLOT_ADDR_W-1:0] write_addr;
  anf_alloc_req_t                   write_data;
  logic                             read;
  logic           [SLOT_ADDR_W-1:0] read_addr;
  logic           [    READERS-1:0] rd_want;
  logic           [    READERS-1:0] rd_grant;
  logic           [   READER_W-1:0] rd_turn;

  // Write descriptors, streams taking turns
  assign wr_pick = (wr_valid[STREAM_HOST] && wr_valid[STREAM_GC]) ? wr_turn : wr_valid[STREAM_GC];
  assign wr_grant[STREAM_HOST] = wr_valid[STREAM_HOST] && wr_pick == STREAM_HOST;
  assign wr_grant[STREAM_GC] = wr_valid[STREAM_GC] && wr_pick == STREAM_GC;
  assign write = |wr_valid;
  assign write_addr = (SLOT_ADDR_W'(JOB_IDX_W'(wr_job[wr_pick])) << 4)
      + (SLOT_ADDR_W'(JOB_IDX_W'(wr_job[wr_pick])) << 3) + SLOT_ADDR_W'(wr_index[wr_pick]);
  assign write_data = wr_data[wr_pick];

  // Read descriptors, round robin over fetch, completion and reallocation
  assign rd_want = {realloc_rd_valid, done_rd_valid, fetch_rd_valid};

  always_comb begin
    rd_grant  = '0;
    read_addr = fetch_rd_addr;
    for (int k = READERS - 1; k >= 0; k--) begin
      if (rd_want[READER_W'(rd_turn+READER_W'(k))]) begin
        rd_grant = '0;
        rd_grant[READER_W'(rd_turn+READER_W'(k))] = 1'b1;
      end
    end
    for (int s = 0; s < STREAMS; s++) begin
      if (rd_grant[RD_REALLOC+s]) begin
        read_addr = realloc_rd_addr[s];
      end
    end
    if (rd_grant[RD_DONE]) begin
      read_addr = done_rd_addr;
    end
  end

  assign read = |rd_grant;
  assign fetch_rd_grant = rd_grant[RD_FETCH];
  assign done_rd_grant = rd_grant[RD_DONE];
  assign realloc_rd_grant = rd_grant[RD_REALLOC+:STREAMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_turn <= 1'b0;
      rd_turn <= '0;
    end else begin
      if (&wr_valid) begin
        wr_turn <= ~wr_turn;
      end
      for (int r = 0; r < READERS; r++) begin
        if (rd_grant[r]) begin
          rd_turn <= READER_W'(r + 1);
        end
      end
    end
  end

  anf_ram_1r1w #(
      .WIDTH($bits(anf_alloc_req_t)),
      .DEPTH(JOBS * SLOTS_PER_DIE_WL)
  ) u_slots (
      .clk(clk),
      .write(write),
      .write_addr(write_addr),
      .write_data(write_data),
      .read(read),
      .read_addr(read_addr),
      .read_data(read_data)
  );

`ifndef SYNTHESIS
  one_slot_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_grant));
  one_slot_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_grant));
`endif

endmodule
