// Frozen-row window writes

module anf_alloc_frozen #(
    parameter int unsigned BLOCKS = 16,
    parameter int unsigned DIES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic write_valid,
    input logic [$clog2(BLOCKS)-1:0] write_block,
    input logic [DIES-1:0] write_row,
    input logic table_access,
    input logic window_write,
    input logic op_idle,
    input logic entry_empty,
    input logic [DIES-1:0] pending_row,
    output logic read_grant,
    output logic write_grant,
    output logic busy,
    output logic direct,
    output logic [$clog2(BLOCKS)-1:0] block,
    output logic [DIES-1:0] row,
    output logic [DIES-1:0] merged_row
);

  typedef enum logic [1:0] {
    FROZEN_IDLE,
    FROZEN_READ,
    FROZEN_LATCH,
    FROZEN_WRITE
  } frozen_state_e;

  frozen_state_e            state;
  logic          [DIES-1:0] pending;

  // The state read and the row write hold every other table user, so no open
  // can take the row in between.
  assign read_grant = state == FROZEN_READ && !table_access && op_idle;
  assign write_grant = state == FROZEN_WRITE && !window_write;
  assign busy = read_grant || state == FROZEN_LATCH || state == FROZEN_WRITE;
  assign merged_row = pending | row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state   <= FROZEN_IDLE;
      block   <= '0;
      row     <= '0;
      direct  <= 1'b0;
      pending <= '0;
    end else begin
      case (state)
        FROZEN_IDLE: begin
          if (write_valid) begin
            block <= write_block;
            row   <= write_row;
            state <= FROZEN_READ;
          end
        end
        FROZEN_READ: begin
          if (read_grant) begin
            state <= FROZEN_LATCH;
          end
        end
        FROZEN_LATCH: begin
          direct  <= entry_empty;
          pending <= pending_row;
          state   <= FROZEN_WRITE;
        end
        FROZEN_WRITE: begin
          if (write_grant) begin
            state <= FROZEN_IDLE;
          end
        end
        default: state <= FROZEN_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  write_alone :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> state == FROZEN_IDLE);
`endif

endmodule
