// Superblock erase

module anf_alloc_erase
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic victim_valid,
    output logic victim_ready,
    input logic [$clog2(CFG.blocks)-1:0] victim_block,
    output logic read_req,
    output logic write_req,
    input logic grant,
    output logic [$clog2(CFG.blocks)-1:0] block,
    output logic busy,
    input logic [CFG.channels*CFG.ces-1:0] frozen_row,
    input logic [CFG.channels*CFG.ces-1:0] pending_row,
    input logic [CFG.channels*CFG.ces-1:0] grown_dies,
    input logic merge_valid,
    input logic [CFG.channels*CFG.ces-1:0] merge_row,
    output logic [CFG.channels*CFG.ces-1:0] new_row,
    output logic retire,
    output logic erase_valid,
    input logic erase_ready,
    output anf_erase_job_t erase,
    input logic erase_done_valid,
    output logic erase_done_ready,
    input anf_erase_done_t erase_done
);

  localparam int unsigned DIES = CFG.channels * CFG.ces;

  typedef enum logic [2:0] {
    ERASE_IDLE,
    ERASE_READ,
    ERASE_ROW,
    ERASE_ISSUE,
    ERASE_WAIT,
    ERASE_CHECK,
    ERASE_WRITE
  } erase_state_e;

  erase_state_e            state;
  logic         [DIES-1:0] row;
  logic         [DIES-1:0] left;
  logic         [DIES-1:0] outstanding;
  logic         [DIES-1:0] failed;
  logic         [DIES-1:0] done_bit;
  logic         [DIES-1:0] issue_bit;
  logic         [DIES-1:0] good;
  logic         [DIES-1:0] read_row;

  function automatic logic [$clog2(DIES)-1:0] lowest(logic [DIES-1:0] mask);
    logic [$clog2(DIES)-1:0] found;
    found = '0;
    for (int i = DIES - 1; i >= 0; i--) begin
      if (mask[i]) begin
        found = ($clog2(DIES))'(i);
      end
    end
    return found;
  endfunction

  // Erase every die that stays good, one superblock at a time
  assign victim_ready = init_done && state == ERASE_IDLE;
  assign read_req = state == ERASE_READ;
  assign write_req = state == ERASE_WRITE;
  assign busy = state != ERASE_IDLE && state != ERASE_READ;
  assign issue_bit = DIES'(1) << lowest(left);
  assign done_bit = erase_done_valid ? DIES'(1) << erase_done.die : '0;
  assign good = ~(row | failed);
  assign new_row = row | failed;
  assign read_row = frozen_row | pending_row | grown_dies | (merge_valid ? merge_row : '0);
  assign erase_valid = state == ERASE_ISSUE && |left;
  assign erase.die = DIE_W'(lowest(left));
  assign erase.block = BLOCK_W'(block);
  assign erase_done_ready = init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= ERASE_IDLE;
      block       <= '0;
      row         <= '0;
      left        <= '0;
      outstanding <= '0;
      failed      <= '0;
      retire      <= 1'b0;
    end else begin
      if (erase_done_valid) begin
        outstanding <= outstanding & ~done_bit;
        if (!erase_done.pass) begin
          failed <= failed | done_bit;
        end
      end
      case (state)
        ERASE_IDLE: begin
          if (victim_valid && victim_ready) begin
            block <= victim_block;
            state <= ERASE_READ;
          end
        end
        ERASE_READ: begin
          if (grant) begin
            state <= ERASE_ROW;
          end
        end
        ERASE_ROW: begin
          row    <= read_row;
          left   <= ~read_row;
          failed <= '0;
          state  <= ERASE_ISSUE;
        end
        ERASE_ISSUE: begin
          if (left == '0) begin
            state <= ERASE_WAIT;
          end else if (erase_ready) begin
            left        <= left & ~issue_bit;
            outstanding <= (outstanding & ~done_bit) | issue_bit;
          end
        end
        ERASE_WAIT: begin
          if (outstanding == '0) begin
            state <= ERASE_CHECK;
          end
        end

        // Retire a superblock left with fewer than two good dies
        ERASE_CHECK: begin
          retire <= (good & (good - 1'b1)) == '0;
          state  <= ERASE_WRITE;
        end
        ERASE_WRITE: begin
          if (grant) begin
            state <= ERASE_IDLE;
          end
        end
        default: state <= ERASE_IDLE;
      endcase
      if (merge_valid && state != ERASE_ROW) begin
        row <= row | merge_row;
      end
    end
  end

`ifndef SYNTHESIS
  erase_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      erase_valid && !erase_ready |=> erase_valid && $stable(
      erase
  ));
  erase_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      erase_done_valid |-> (outstanding & done_bit) != '0 && erase_done.block == BLOCK_W'(block));
  merge_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> busy);
`endif

endmodule
