// Staging SRAM and port arbiter

module anf_stage_sram
  import anf_pkg::*;
#(
    parameter int unsigned ROWS  = 2048,
    parameter int unsigned ROW_W = 1024
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // fetch row writes
    input  logic                    fetch_valid,
    output logic                    fetch_ready,
    input  logic [$clog2(ROWS)-1:0] fetch_row,
    input  logic [       ROW_W-1:0] fetch_data,
    // AXI-out row reads
    input  logic                    out_valid,
    output logic                    out_ready,
    input  logic [$clog2(ROWS)-1:0] out_row,
    output logic                    out_rsp_valid,
    // encoder row reads
    input  logic                    enc_valid,
    output logic                    enc_ready,
    input  logic [$clog2(ROWS)-1:0] enc_row,
    output logic                    enc_rsp_valid,
    // decoder row writes
    input  logic                    dec_valid,
    output logic                    dec_ready,
    input  logic [$clog2(ROWS)-1:0] dec_row,
    input  logic [       ROW_W-1:0] dec_data,
    // shared read data
    output logic [       ROW_W-1:0] read_data
);

  localparam int unsigned PORTS = 4;
  localparam int unsigned ROW_AW = $clog2(ROWS);

  typedef enum logic [1:0] {
    PORT_FETCH = 2'd0,
    PORT_OUT   = 2'd1,
    PORT_ENC   = 2'd2,
    PORT_DEC   = 2'd3
  } port_e;

  logic  [ PORTS-1:0] request;
  logic  [ PORTS-1:0] grant;
  logic  [       1:0] pointer;
  port_e              winner;
  logic               any_request;
  logic               ram_enable;
  logic               ram_write;
  logic  [ROW_AW-1:0] ram_row;
  logic  [ ROW_W-1:0] ram_data;
  logic               out_pending;
  logic               enc_pending;

  assign request = {dec_valid, enc_valid, out_valid, fetch_valid};
  assign any_request = |request;

  // Pick the first requester at or after the pointer
  always_comb begin
    winner = port_e'(pointer);
    for (int offset = PORTS - 1; offset >= 0; offset--) begin
      if (request[2'(pointer+2'(offset))]) begin
        winner = port_e'(pointer + 2'(offset));
      end
    end
  end

  always_comb begin
    grant = '0;
    if (any_request) begin
      grant[winner] = 1'b1;
    end
  end

  assign fetch_ready = grant[PORT_FETCH];
  assign out_ready   = grant[PORT_OUT];
  assign enc_ready   = grant[PORT_ENC];
  assign dec_ready   = grant[PORT_DEC];

  // Rotate past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer     <= '0;
      out_pending <= 1'b0;
      enc_pending <= 1'b0;
    end else begin
      if (any_request) begin
        pointer <= 2'(winner) + 2'd1;
      end
      out_pending <= grant[PORT_OUT];
      enc_pending <= grant[PORT_ENC];
    end
  end

  assign out_rsp_valid = out_pending;
  assign enc_rsp_valid = enc_pending;

  // Drive the array
  always_comb begin
    ram_enable = any_request;
    ram_write  = 1'b0;
    ram_row    = fetch_row;
    ram_data   = fetch_data;
    unique case (winner)
      PORT_FETCH: begin
        ram_write = 1'b1;
        ram_row   = fetch_row;
        ram_data  = fetch_data;
      end
      PORT_OUT: ram_row = out_row;
      PORT_ENC: ram_row = enc_row;
      PORT_DEC: begin
        ram_write = 1'b1;
        ram_row   = dec_row;
        ram_data  = dec_data;
      end
    endcase
  end

  anf_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_array (
      .clk(clk),
      .enable(ram_enable),
      .write(ram_write),
      .addr(ram_row),
      .write_data(ram_data),
      .read_data(read_data)
  );

`ifndef SYNTHESIS
  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  no_idle_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
`endif

endmodule
