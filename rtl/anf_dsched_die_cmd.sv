// Die command encoding

module anf_dsched_die_cmd
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic [DIE_W-1:0] die_id,
    input anf_dsched_state_e state,
    input anf_dsched_kind_e kind,
    input anf_dsched_issue_e issue_queue,
    input logic [GROUP_ID_W-1:0] group,
    input logic held_room,
    input logic out_room,
    input logic [BLOCK_W-1:0] group_block,
    input logic [PAGE_W-1:0] group_page,
    input logic [1:0] planes,
    input logic [OFFSET_W-1:0] offset,
    input logic cache_last,
    // The staging slot comes in separately
    /* verilator lint_off UNUSEDSIGNAL */
    input anf_dsched_read_t read,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [OP_W-1:0] op,
    input logic [STG_SLOT_W-1:0] stg_slot,
    input logic [1:0] fail_cw,
    input logic [6:0] cw,
    input logic [BLOCK_W-1:0] block,
    input logic [PAGE_W-1:0] page_base,
    input logic next_valid,
    input logic [GROUP_ID_W-1:0] next_group,
    input logic [COUNT_W-1:0] remaining,
    output logic svc_valid,
    output anf_dsched_svc_req_t svc_req,
    output logic cmd_valid,
    output anf_chan_cmd_t cmd,
    output logic cmd_long,
    output logic requeue_valid,
    output anf_dsched_requeue_t requeue,
    output anf_cw_desc_t fail
);

  localparam int unsigned CW_W = 7;

  // Only the plane of the op in hand is read here
  /* verilator lint_off UNUSEDSIGNAL */
  anf_ppa_t op_ppa;
  /* verilator lint_on UNUSEDSIGNAL */

  // Service request of the state
  always_comb begin
    svc_valid     = 1'b0;
    svc_req       = '0;
    svc_req.die   = die_id;
    svc_req.group = group;
    unique case (state)
      DIE_READ_ISSUE: begin
        svc_valid = 1'b1;
        unique case (issue_queue)
          ISSUE_GC: svc_req.kind = SVC_ISSUE_GC;
          ISSUE_RECOV: svc_req.kind = SVC_ISSUE_RECOV;
          default: svc_req.kind = SVC_ISSUE_READ;
        endcase
      end
      DIE_PEEK: begin
        svc_valid    = 1'b1;
        svc_req.kind = SVC_ISSUE_READ;
      end
      DIE_OUT_POP: begin
        svc_valid    = held_room;
        svc_req.kind = SVC_POP_GROUP;
      end
      DIE_PROG_POP: begin
        svc_valid    = 1'b1;
        svc_req.kind = SVC_POP_PROG;
      end
      DIE_ERASE_POP: begin
        svc_valid    = 1'b1;
        svc_req.kind = SVC_POP_ERASE;
      end
      default: svc_req.kind = SVC_POP_GROUP;
    endcase
  end

  // Group handed back on a give-way. The popped op was the last of its group
  // when the count after its pop was zero, and the pool then opens a new group.
  assign op_ppa = anf_ppa_t'(read.req.ppa);

  always_comb begin
    requeue_valid    = state == DIE_REQUEUE;
    requeue          = '0;
    requeue.die      = die_id;
    requeue.rclass   = read.req.rclass;
    requeue.owner    = read.req.owner;
    requeue.block    = group_block;
    requeue.page     = group_page;
    requeue.offset   = offset;
    if (next_valid) begin
      requeue.group = next_group;
      requeue.live  = 1'b1;
    end else begin
      requeue.group    = group;
      requeue.live     = remaining != '0;
      requeue.op_valid = 1'b1;
      requeue.op       = op;
      requeue.planes   = op_ppa.plane ? 2'b10 : 2'b01;
    end
  end

  // Descriptor of the op in hand
  always_comb begin
    fail          = '0;
    fail.rclass   = read.req.rclass;
    fail.owner    = read.req.owner;
    fail.op       = op;
    fail.stg_slot = stg_slot;
    fail.cw_index = (read.req.rclass == RC_RECOV) ? read.cw_index : fail_cw;
    fail.lpn      = read.req.lpn;
    fail.ppa      = read.req.ppa;
    fail.parity   = read.parity;
    fail.raw_only = read.raw_only;
    fail.peer     = read.peer;
  end

  // Channel command of the state
  always_comb begin
    anf_ppa_t address;
    address     = '0;
    address.die = die_id;
    cmd         = '0;
    cmd.ce      = die_ce(CFG, die_id);
    cmd_valid   = 1'b0;
    cmd_long    = 1'b0;
    unique case (state)
      DIE_RESET: begin
        cmd_valid = 1'b1;
        cmd.op    = CH_RESET;
      end
      DIE_READ_CMD: begin
        cmd_valid       = 1'b1;
        cmd.op          = CH_READ;
        address.block   = group_block;
        address.page    = group_page;
        address.plane   = planes == 2'b10;
        cmd.multi_plane = planes == 2'b11;
        cmd.feat_addr   = {offset[OFFSET_W-1], 3'b000, offset[3:0]};
      end
      DIE_CACHE_CMD: begin
        cmd_valid     = 1'b1;
        cmd.op        = CH_READ;
        cmd.cache     = 1'b1;
        cmd.cw_index  = CW_W'(cache_last);
        address.block = group_block;
        address.page  = group_page;
        address.plane = planes == 2'b10;
      end
      DIE_OUT_CMD: begin
        cmd_valid         = out_room;
        cmd_long          = 1'b1;
        cmd.op            = CH_DATA_OUT;
        address           = anf_ppa_t'(read.req.ppa);
        cmd.desc          = fail;
        cmd.desc.cw_index = read.cw_index;
      end
      DIE_PROG_CMD: begin
        cmd_valid     = 1'b1;
        cmd_long      = 1'b1;
        cmd.op        = CH_PROG_CW;
        cmd.cw_index  = cw;
        address.block = block;
        address.page  = page_base;
        address.plane = cw[4];
        address.slot  = cw[3:2];
      end
      DIE_DROP_CMD: begin
        cmd_valid    = 1'b1;
        cmd_long     = 1'b1;
        cmd.op       = CH_PROG_DROP;
        cmd.cw_index = cw;
      end
      DIE_ERASE_CMD: begin
        cmd_valid       = 1'b1;
        cmd.op          = CH_ERASE;
        cmd.multi_plane = 1'b1;
        address.block   = block;
      end
      DIE_SUSPEND_CMD: begin
        cmd_valid         = 1'b1;
        cmd.op            = CH_SUSPEND;
        cmd.suspend_erase = kind == KIND_ERASE;
      end
      DIE_RESUME_CMD: begin
        cmd_valid         = 1'b1;
        cmd.op            = CH_RESUME;
        cmd.suspend_erase = kind == KIND_ERASE;
      end
      DIE_STATUS_CMD: begin
        cmd_valid = 1'b1;
        cmd.op    = CH_STATUS;
      end
      default: cmd.op = CH_STATUS;
    endcase
    cmd.ppa = PPA_W'(address);
  end

endmodule
