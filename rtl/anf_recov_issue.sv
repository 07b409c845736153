// Recovery reads and rebuild offers

module anf_recov_issue
  import anf_pkg::*;
  import anf_recov_pkg::*;
#(
    parameter  int unsigned CONTEXTS  = 8,
    localparam int unsigned CONTEXT_W = (CONTEXTS <= 1) ? 1 : $clog2(CONTEXTS)
) (
    input logic clk,
    input logic rst_n,

    // Context records
    input logic         [CONTEXTS-1:0]             read_want,
    input logic         [CONTEXTS-1:0]             read_offset_valid,
    input logic         [CONTEXTS-1:0][STEP_W-1:0] read_step,
    input logic         [CONTEXTS-1:0]             rebuild_want,
    input anf_cw_desc_t [CONTEXTS-1:0]             context_desc,

    // Contexts taken this cycle
    output logic                 read_take,
    output logic [CONTEXT_W-1:0] read_pick,
    output logic                 rebuild_take,
    output logic [CONTEXT_W-1:0] rebuild_pick,

    // Recovery reads
    output logic            read_valid,
    input  logic            read_ready,
    output anf_recov_read_t read,

    // Stripe rebuild
    output logic                       rebuild_valid,
    input  logic                       rebuild_ready,
    output logic         [RECOV_W-1:0] rebuild_context,
    output anf_cw_desc_t               rebuild_desc,

    // Refresh flags
    input  logic               result_refresh_valid,
    input  logic [BLOCK_W-1:0] result_refresh,
    output logic               refresh_flag_valid,
    output logic [BLOCK_W-1:0] refresh_flag
);

  logic               read_load;
  logic               read_pick_valid;
  logic               rebuild_load;
  logic               rebuild_pick_valid;
  logic               refresh_pending;
  logic [BLOCK_W-1:0] rebuild_block;
  logic [BLOCK_W-1:0] refresh_block;

  // Pick the lowest context that wants a read
  always_comb begin
    read_pick_valid    = 1'b0;
    read_pick          = '0;
    rebuild_pick_valid = 1'b0;
    rebuild_pick       = '0;
    for (int index = CONTEXTS - 1; index >= 0; index--) begin
      if (read_want[index]) begin
        read_pick_valid = 1'b1;
        read_pick       = CONTEXT_W'(index);
      end
      if (rebuild_want[index]) begin
        rebuild_pick_valid = 1'b1;
        rebuild_pick       = CONTEXT_W'(index);
      end
    end
  end

  assign read_load = !read_valid || read_ready;
  assign read_take = read_load && read_pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else if (read_load) begin
      read_valid <= read_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_take) begin
      read.desc          <= context_desc[read_pick];
      read.desc.rclass   <= RC_RECOV;
      read.desc.owner    <= OWNER_W'(read_pick);
      read.desc.raw_only <= 1'b1;
      read.desc.peer     <= 1'b0;
      read.offset_valid  <= read_offset_valid[read_pick];
      read.offset        <= read_step[read_pick];
    end
  end

  // Offer one context at a time to the rebuild, which waits while its refresh flag is pending
  assign rebuild_load = (!rebuild_valid || rebuild_ready) && !refresh_pending;
  assign rebuild_take = rebuild_load && rebuild_pick_valid;
  assign rebuild_block = context_desc[rebuild_pick].ppa[PPA_W-1-:BLOCK_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuild_valid <= 1'b0;
    end else if (rebuild_load) begin
      rebuild_valid <= rebuild_pick_valid;
    end else if (rebuild_ready) begin
      rebuild_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rebuild_take) begin
      rebuild_context <= RECOV_W'(rebuild_pick);
      rebuild_desc    <= context_desc[rebuild_pick];
      refresh_block   <= rebuild_block;
    end
  end

  // Flag the superblock of a request handed to the rebuild, after any result's flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_pending <= 1'b0;
    end else if (rebuild_take) begin
      refresh_pending <= 1'b1;
    end else if (!result_refresh_valid) begin
      refresh_pending <= 1'b0;
    end
  end

  assign refresh_flag_valid = result_refresh_valid || refresh_pending;
  assign refresh_flag = result_refresh_valid ? result_refresh : refresh_block;

`ifndef SYNTHESIS
  hold_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_ready |=> read_valid && $stable(
      read
  ));
  hold_rebuild :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_valid && !rebuild_ready |=> rebuild_valid && $stable(
      rebuild_context
  ) && $stable(
      rebuild_desc
  ));
  one_offer_per_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      rebuild_valid && rebuild_ready |=> !rebuild_valid || rebuild_context != $past(
      rebuild_context
  ));
`endif

endmodule
