// Die context read group registers

module anf_dsched_die_group
  import anf_pkg::*;
  import anf_dsched_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic load_issue,
    input logic load_peek,
    input logic load_pop,
    input logic load_next,
    // Kind and die were used for the routing
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_dsched_svc_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [GROUP_ID_W-1:0] group,
    output anf_read_class_e rclass,
    output logic [OWNER_W-1:0] owner,
    output logic [BLOCK_W-1:0] block,
    output logic [PAGE_W-1:0] page,
    output logic [1:0] planes,
    output logic [OFFSET_W-1:0] offset,
    output logic [COUNT_W-1:0] remaining,
    output logic [OP_W-1:0] op,
    output anf_dsched_read_t read,
    output anf_read_class_e next_class,
    output logic [GROUP_ID_W-1:0] next_group
);

  // Next group, taken early to chain cache reads
  logic             [  OFFSET_W-1:0] next_offset;
  logic             [   OWNER_W-1:0] next_owner;
  logic             [   BLOCK_W-1:0] next_block;
  logic             [    PAGE_W-1:0] next_page;
  logic             [           1:0] next_planes;
  logic             [   COUNT_W-1:0] next_count;

  // Load the group of the state, one source per cycle
  always_ff @(posedge clk) begin
    if (load_issue) begin
      group  <= rsp.group;
      rclass <= rsp.rclass;
      owner  <= rsp.owner;
      block  <= rsp.block;
      page   <= rsp.page;
      planes <= rsp.planes;
      offset <= rsp.offset;
    end
    if (load_peek) begin
      next_group  <= rsp.group;
      next_class  <= rsp.rclass;
      next_offset <= rsp.offset;
      next_owner  <= rsp.owner;
      next_block  <= rsp.block;
      next_page   <= rsp.page;
      next_planes <= rsp.planes;
      next_count  <= rsp.count;
    end
    if (load_pop) begin
      op   <= rsp.op;
      read <= anf_dsched_read_t'(rsp.payload);
    end
    if (load_next) begin
      group  <= next_group;
      rclass <= next_class;
      offset <= next_offset;
      owner  <= next_owner;
      block  <= next_block;
      page   <= next_page;
      planes <= next_planes;
    end
  end

  // The count after a pop includes host reads that joined the issued group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining <= '0;
    end else if (load_issue || load_pop) begin
      remaining <= rsp.count;
    end else if (load_next) begin
      remaining <= next_count;
    end
  end

`ifndef SYNTHESIS
  one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {load_issue, load_peek, load_pop, load_next}
  ));
`endif

endmodule
