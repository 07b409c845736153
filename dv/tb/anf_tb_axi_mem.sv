// Testbench AXI4 memory

// The bytes, fault plans and access journals live in C (anf_tb_axi_mem.cpp).
// Python reaches the same structure through the address in storage.
import "DPI-C" function longint unsigned anf_tb_mem_open(
  input longint unsigned bytes,
  input int unsigned lanes
);
import "DPI-C" function int anf_tb_mem_write(
  input longint unsigned handle,
  input longint unsigned addr,
  input bit [255:0] data,
  input bit [31:0] strobe
);
import "DPI-C" function int anf_tb_mem_read(
  input longint unsigned handle,
  input longint unsigned addr,
  output bit [255:0] data
);

module anf_tb_axi_mem #(
    parameter int unsigned     DATA_W = 256,
    parameter int unsigned     ID_W   = 4,
    parameter int unsigned     ADDR_W = 64,
    parameter longint unsigned BYTES  = 64'h100_0000
) (
    input  logic                clk,
    input  logic                tb_rst_n,
    input  logic                rst_n,
    input  logic [         4:0] pause,
    input  logic [    ID_W-1:0] awid,
    input  logic [  ADDR_W-1:0] awaddr,
    input  logic [         7:0] awlen,
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    input  logic                awvalid,
    output logic                awready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    input  logic                wvalid,
    output logic                wready,
    output logic [    ID_W-1:0] bid,
    output logic [         1:0] bresp,
    output logic                bvalid,
    input  logic                bready,
    input  logic [    ID_W-1:0] arid,
    input  logic [  ADDR_W-1:0] araddr,
    input  logic [         7:0] arlen,
    input  logic [         2:0] arsize,
    input  logic [         1:0] arburst,
    input  logic                arvalid,
    output logic                arready,
    output logic [    ID_W-1:0] rid,
    output logic [  DATA_W-1:0] rdata,
    output logic [         1:0] rresp,
    output logic                rlast,
    output logic                rvalid,
    input  logic                rready
);

  localparam int unsigned LANES = DATA_W / 8;
  localparam int unsigned MAX_W = 256;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned INDEX_W = $clog2(QUEUE_DEPTH);
  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] RESP_OKAY = 2'd0;
  localparam logic [1:0] RESP_SLVERR = 2'd2;
  localparam int unsigned P_AW = 0;
  localparam int unsigned P_W = 1;
  localparam int unsigned P_B = 2;
  localparam int unsigned P_AR = 3;
  localparam int unsigned P_R = 4;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
  } request_t;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] wrap_low;
    logic [ADDR_W-1:0] wrap_high;
    logic [8:0]        left;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              error;
  } burst_t;

  // Shared with Python through VPI
  longint unsigned        storage;
  logic            [31:0] read_beats;
  logic            [31:0] read_bursts;
  logic            [31:0] write_bursts;

  initial begin
    storage = anf_tb_mem_open(BYTES, LANES);
  end

  function automatic burst_t start_burst(request_t request);
    burst_t          burst;
    longint unsigned total;
    burst.id = request.id;
    burst.addr = request.addr & ~((ADDR_W'(1) << request.size) - 1'b1);
    burst.left = {1'b0, request.len};
    burst.size = request.size;
    burst.burst = request.burst;
    burst.error = 1'b0;
    total = (longint'(request.len) + 1) << request.size;
    burst.wrap_low = request.addr & ~ADDR_W'(total - 1);
    burst.wrap_high = burst.wrap_low + ADDR_W'(total);
    return burst;
  endfunction

  function automatic burst_t advance(burst_t burst);
    burst_t next;
    next = burst;
    next.left = burst.left - 1'b1;
    if (burst.burst != BURST_FIXED) begin
      next.addr = burst.addr + (ADDR_W'(1) << burst.size);
      if (burst.burst == BURST_WRAP && next.addr == burst.wrap_high) begin
        next.addr = burst.wrap_low;
      end
    end
    return next;
  endfunction

  function automatic longint unsigned word_address(logic [ADDR_W-1:0] addr);
    return longint'(addr) & ~64'(LANES - 1);
  endfunction

  // Channels held in reset and on request from Python, one cycle late
  logic [4:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '1;
    end else begin
      held <= pause;
    end
  end

  // Write address queue
  request_t               aw_queue     [QUEUE_DEPTH];
  logic     [COUNT_W-1:0] aw_count;
  logic                   aw_take;

  // Write burst in progress and its responses
  burst_t                 write_burst;
  logic                   write_active;
  logic     [   ID_W-1:0] b_id         [QUEUE_DEPTH];
  logic     [        1:0] b_resp       [QUEUE_DEPTH];
  logic     [COUNT_W-1:0] b_count;
  logic                   w_take;
  logic                   b_take;

  // Read address queue, burst in progress and output beat
  request_t               ar_queue     [QUEUE_DEPTH];
  logic     [COUNT_W-1:0] ar_count;
  logic                   ar_take;
  burst_t                 read_burst;
  logic                   read_active;
  logic                   r_full;
  logic                   r_take;
  logic                   r_load;

  assign awready = !held[P_AW] && aw_count < COUNT_W'(QUEUE_DEPTH);
  assign aw_take = awvalid && awready;

  assign wready = !held[P_W] && write_active && b_count < COUNT_W'(QUEUE_DEPTH);
  assign w_take = wvalid && wready;

  assign bvalid = b_count != '0 && !held[P_B];
  assign bid = b_id[0];
  assign bresp = b_resp[0];
  assign b_take = bvalid && bready;

  assign arready = !held[P_AR] && ar_count < COUNT_W'(QUEUE_DEPTH);
  assign ar_take = arvalid && arready;

  assign rvalid = r_full && !held[P_R];
  assign r_take = rvalid && rready;
  assign r_load = read_active && (!r_full || r_take);

  // Write side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= '0;
      write_active <= 1'b0;
      write_burst <= '0;
      b_count <= '0;
      for (int index = 0; index < QUEUE_DEPTH; index++) begin
        aw_queue[index] <= '0;
        b_id[index] <= '0;
        b_resp[index] <= '0;
      end
    end else begin : write_side
      logic   [COUNT_W-1:0] aw_level;
      logic   [COUNT_W-1:0] b_level;
      burst_t               burst;
      logic                 active;

      aw_level = aw_count;
      b_level = b_count;
      burst = write_burst;
      active = write_active;

      // Retire the oldest response
      if (b_take) begin
        b_id[0]   <= b_id[1];
        b_resp[0] <= b_resp[1];
        b_level = b_level - 1'b1;
      end

      // Store one beat, skipping the bytes of a planted fault
      if (w_take) begin
        if (anf_tb_mem_write(
                storage, word_address(burst.addr), MAX_W'(wdata), 32'(wstrb)
            ) != 0) begin
          burst.error = 1'b1;
        end
        if (burst.left == '0) begin
          b_id[INDEX_W'(b_level)]   <= burst.id;
          b_resp[INDEX_W'(b_level)] <= burst.error ? RESP_SLVERR : RESP_OKAY;
          b_level = b_level + 1'b1;
          active  = 1'b0;
        end
        burst = advance(burst);
      end

      // Start the next burst
      if (!active && aw_level != '0) begin
        burst  = start_burst(aw_queue[0]);
        active = 1'b1;
        aw_queue[0] <= aw_queue[1];
        aw_level = aw_level - 1'b1;
      end

      if (aw_take) begin
        aw_queue[INDEX_W'(aw_level)] <= '{
            id: awid,
            addr: awaddr,
            len: awlen,
            size: awsize,
            burst: awburst
        };
        aw_level = aw_level + 1'b1;
      end

      aw_count <= aw_level;
      b_count <= b_level;
      write_burst <= burst;
      write_active <= active;
    end
  end

  // Read side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_count <= '0;
      read_active <= 1'b0;
      read_burst <= '0;
      r_full <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      for (int index = 0; index < QUEUE_DEPTH; index++) begin
        ar_queue[index] <= '0;
      end
    end else begin : read_side
      logic   [COUNT_W-1:0] ar_level;
      burst_t               burst;
      logic                 active;
      /* verilator lint_off UNUSEDSIGNAL */
      logic   [  MAX_W-1:0] word;
      /* verilator lint_on UNUSEDSIGNAL */

      ar_level = ar_count;
      burst = read_burst;
      active = read_active;

      if (r_take) begin
        r_full <= 1'b0;
      end

      // Fetch the next beat into the output register
      if (r_load) begin
        rresp <= anf_tb_mem_read(
            storage, word_address(burst.addr), word
        ) != 0 ? RESP_SLVERR : RESP_OKAY;
        rdata <= word[DATA_W-1:0];
        rid <= burst.id;
        rlast <= burst.left == '0;
        r_full <= 1'b1;
        if (burst.left == '0) begin
          active = 1'b0;
        end
        burst = advance(burst);
      end

      if (!active && ar_level != '0) begin
        burst  = start_burst(ar_queue[0]);
        active = 1'b1;
        ar_queue[0] <= ar_queue[1];
        ar_level = ar_level - 1'b1;
      end

      if (ar_take) begin
        ar_queue[INDEX_W'(ar_level)] <= '{
            id: arid,
            addr: araddr,
            len: arlen,
            size: arsize,
            burst: arburst
        };
        ar_level = ar_level + 1'b1;
      end

      ar_count <= ar_level;
      read_burst <= burst;
      read_active <= active;
    end
  end

  // Count through design resets, for the Python journals
  always_ff @(posedge clk or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      read_beats   <= '0;
      read_bursts  <= '0;
      write_bursts <= '0;
    end else begin
      if (r_load) begin
        read_beats <= read_beats + 1'b1;
      end
      if (r_load && read_burst.left == '0) begin
        read_bursts <= read_bursts + 1'b1;
      end
      if (w_take && write_burst.left == '0) begin
        write_bursts <= write_bursts + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Beats match the burst length
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> wlast == (write_burst.left == '0));
  // An INCR burst stays inside its 4 KiB page
  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_take && awburst == 2'd1 |-> (awaddr & 64'hFFF) + ((longint'(awlen) + 1) << awsize) <= 64'h1000);
  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_take && arburst == 2'd1 |-> (araddr & 64'hFFF) + ((longint'(arlen) + 1) << arsize) <= 64'h1000);
  // No narrower lane count than the transfer size
  assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> (1 << awsize) <= LANES);
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> (1 << arsize) <= LANES);
`endif

endmodule
