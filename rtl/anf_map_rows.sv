// Map tag and data rows

module anf_map_rows #(
    parameter int unsigned SETS = 4,
    parameter int unsigned SET_W = $clog2(SETS),
    parameter int unsigned TAG_ROW_W = 32,
    parameter int unsigned DATA_ROW_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic init_active,
    input logic [SET_W-1:0] init_set,
    input logic read,
    input logic [SET_W-1:0] read_set,
    input logic [SET_W-1:0] p1_set,
    input logic p3_write,
    input logic [SET_W-1:0] p3_set,
    input logic [TAG_ROW_W-1:0] p3_tags,
    input logic [DATA_ROW_W-1:0] p3_data,
    output logic [TAG_ROW_W-1:0] p1_tags,
    output logic [DATA_ROW_W-1:0] p1_data
);

  logic [ TAG_ROW_W-1:0] ram_tags;
  logic [DATA_ROW_W-1:0] ram_data;
  logic                  w1_write;
  logic [     SET_W-1:0] w1_set;
  logic [ TAG_ROW_W-1:0] w1_tags;
  logic [DATA_ROW_W-1:0] w1_data;

  // Read in P0, write from P3
  anf_ram_1r1w #(
      .WIDTH(TAG_ROW_W),
      .DEPTH(SETS)
  ) u_tags (
      .clk(clk),
      .write(init_active || p3_write),
      .write_addr(init_active ? init_set : p3_set),
      .write_data(init_active ? '0 : p3_tags),
      .read(read),
      .read_addr(read_set),
      .read_data(ram_tags)
  );

  anf_ram_1r1w #(
      .WIDTH(DATA_ROW_W),
      .DEPTH(SETS)
  ) u_data (
      .clk(clk),
      .write(p3_write),
      .write_addr(p3_set),
      .write_data(p3_data),
      .read(read),
      .read_addr(read_set),
      .read_data(ram_data)
  );

  // Forward the two writes the read missed
  always_comb begin
    p1_tags = ram_tags;
    p1_data = ram_data;
    if (p3_write && p3_set == p1_set) begin
      p1_tags = p3_tags;
      p1_data = p3_data;
    end else if (w1_write && w1_set == p1_set) begin
      p1_tags = w1_tags;
      p1_data = w1_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_write <= 1'b0;
    end else begin
      w1_write <= p3_write;
    end
  end

  always_ff @(posedge clk) begin
    w1_set  <= p3_set;
    w1_tags <= p3_tags;
    w1_data <= p3_data;
  end

endmodule
