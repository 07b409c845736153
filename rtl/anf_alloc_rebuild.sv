// Free pool rebuild

module anf_alloc_rebuild #(
    parameter int unsigned BLOCKS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic state_written,
    input logic start_ok,
    input logic grant,
    input logic entry_free,
    output logic clear,
    output logic read_req,
    output logic [$clog2(BLOCKS)-1:0] read_index,
    output logic active,
    output logic push,
    output logic [$clog2(BLOCKS)-1:0] push_index
);

  localparam int unsigned ROW_W = $clog2(BLOCKS);

  typedef enum logic [1:0] {
    REBUILD_IDLE,
    REBUILD_CLEAR,
    REBUILD_READ
  } rebuild_state_e;

  rebuild_state_e             state;
  logic                       pending;
  logic                       check;
  logic           [ROW_W-1:0] check_index;

  assign clear = state == REBUILD_CLEAR;
  assign read_req = state == REBUILD_READ;
  assign active = state != REBUILD_IDLE || pending || check;
  assign push = check && entry_free;
  assign push_index = check_index;

  // Walk the state table after firmware rewrites it, restarting on a newer write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= REBUILD_IDLE;
      pending     <= 1'b0;
      read_index  <= '0;
      check       <= 1'b0;
      check_index <= '0;
    end else begin
      check       <= grant;
      check_index <= read_index;
      if (state_written) begin
        pending <= 1'b1;
      end else if (state == REBUILD_CLEAR) begin
        pending <= 1'b0;
      end
      case (state)
        REBUILD_IDLE: begin
          if (pending && start_ok) begin
            state <= REBUILD_CLEAR;
          end
        end
        REBUILD_CLEAR: begin
          read_index <= '0;
          state      <= REBUILD_READ;
        end
        REBUILD_READ: begin
          if (pending) begin
            state <= REBUILD_IDLE;
          end else if (grant) begin
            read_index <= read_index + 1'b1;
            if (read_index == ROW_W'(BLOCKS - 1)) begin
              state <= REBUILD_IDLE;
            end
          end
        end
        default: state <= REBUILD_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  grant_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> read_req);
`endif

endmodule
