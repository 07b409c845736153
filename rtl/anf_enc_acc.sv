// Accumulator read port

module anf_enc_acc
  import anf_pkg::*;
  import anf_ldpc_pkg::*;
#(
    parameter  anf_cfg_t    CFG     = ANF_CFG_FULL,
    parameter  int unsigned ENTRIES = 4 * CW_PER_DIE_WL,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned DIES    = CFG.channels * CFG.ces,
    localparam int unsigned KEY_W   = BLOCK_W + PAGE_W
) (
    input logic clk,
    input logic rst_n,

    // Reads and their answers
    input  logic                      rd_valid,
    output logic                      rd_ready,
    input  anf_acc_rd_t               rd,
    output logic                      beat_valid,
    output logic         [       4:0] beat_index,
    output logic         [DATA_W-1:0] beat_data,
    output logic                      rsp_valid,
    output anf_acc_rsp_t              rsp,

    // Entry records from the intake
    input logic               commit_valid,
    input logic [ENTRY_W-1:0] commit_entry,
    input logic [  KEY_W-1:0] commit_key,
    input logic [   DIES-1:0] commit_members,

    // Encoder pipeline and the accumulators of the core
    output logic               hold,
    input  logic               between,
    input  logic               idle,
    output logic               body_read,
    output logic [ENTRY_W+4:0] body_addr,
    input  logic [ DATA_W-1:0] body_data,
    output logic               tag_read,
    output logic [ENTRY_W-1:0] tag_addr,
    input  logic [ LDPC_Z-1:0] tag_data
);

  localparam int unsigned BODY_BEATS = 32;
  localparam logic [5:0] RECORD_STEP = 6'(BODY_BEATS);

  typedef enum logic [1:0] {
    ACC_IDLE,
    ACC_DRAIN,
    ACC_READ,
    ACC_ANSWER
  } acc_state_e;

  acc_state_e                  state;
  logic                        running;
  logic       [   ENTRY_W-1:0] entry;
  logic                        want_data;
  logic       [           5:0] step;
  logic       [   ENTRIES-1:0] entry_valid;
  logic                        record_read;
  logic       [KEY_W+DIES-1:0] record_data;
  logic                        record_valid;
  logic                        body_read_q;
  logic       [           4:0] body_index_q;

  // Take nothing while in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign rd_ready = running && state == ACC_IDLE;

  // Read the body and the tag only while no codeword is between the intake
  // and the accumulators, so that the entry is read as one snapshot
  assign hold = state == ACC_DRAIN || state == ACC_READ;
  assign body_read = state == ACC_READ && step != RECORD_STEP;
  assign body_addr = {entry, step[4:0]};
  assign tag_read = state == ACC_READ && step == RECORD_STEP && want_data;
  assign tag_addr = entry;
  assign record_read = state == ACC_READ && step == RECORD_STEP;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= ACC_IDLE;
      entry     <= '0;
      want_data <= 1'b0;
      step      <= '0;
    end else begin
      case (state)
        ACC_IDLE: begin
          if (rd_valid && rd_ready) begin
            entry     <= ENTRY_W'({rd.stream, rd.acc}) * ENTRY_W'(CW_PER_DIE_WL)
                + ENTRY_W'(rd.position);
            want_data <= rd.data;
            step <= rd.data ? '0 : RECORD_STEP;
            state <= rd.data ? ACC_DRAIN : ACC_READ;
          end
        end
        ACC_DRAIN: begin
          if (between && idle) begin
            state <= ACC_READ;
          end
        end
        ACC_READ: begin
          step <= step + 6'd1;
          if (step == RECORD_STEP) begin
            state <= ACC_ANSWER;
          end
        end
        ACC_ANSWER: state <= ACC_IDLE;
        default: state <= ACC_IDLE;
      endcase
    end
  end

  // Entry records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid  <= '0;
      record_valid <= 1'b0;
    end else begin
      if (commit_valid) begin
        entry_valid[commit_entry] <= 1'b1;
      end
      if (record_read) begin
        record_valid <= entry_valid[entry];
      end
    end
  end

  anf_ram_1r1w #(
      .WIDTH(KEY_W + DIES),
      .DEPTH(ENTRIES)
  ) records (
      .clk       (clk),
      .write     (commit_valid),
      .write_addr(commit_entry),
      .write_data({commit_key, commit_members}),
      .read      (record_read),
      .read_addr (entry),
      .read_data (record_data)
  );

  // Body beats a cycle after their read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_read_q <= 1'b0;
    end else begin
      body_read_q <= body_read;
    end
  end

  always_ff @(posedge clk) begin
    if (body_read) begin
      body_index_q <= step[4:0];
    end
  end

  assign beat_valid  = body_read_q;
  assign beat_index  = body_index_q;
  assign beat_data   = body_data;

  // Answer with the record, and the tag sum for a data read
  assign rsp_valid   = state == ACC_ANSWER;
  assign rsp.valid   = record_valid;
  assign rsp.block   = record_data[KEY_W+DIES-1-:BLOCK_W];
  assign rsp.page    = record_data[PAGE_W+DIES-1-:PAGE_W];
  assign rsp.members = DIES_MAX'(record_data[DIES-1:0]);
  assign rsp.tag     = want_data ? anf_tag_t'(tag_data) : '0;

`ifndef SYNTHESIS
  read_in_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ACC_READ && want_data |-> idle && between);
  no_record_during_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ACC_READ && want_data |-> !commit_valid);
  one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |=> !rsp_valid);
`endif

endmodule
