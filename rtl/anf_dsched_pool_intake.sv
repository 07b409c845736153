// Die scheduler pool intake

module anf_dsched_pool_intake
  import anf_pkg::*;
  import anf_dsched_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic read_req_valid,
    output logic read_req_ready,
    input anf_read_req_t read_req,
    input logic recov_read_valid,
    output logic recov_read_ready,
    input anf_recov_read_t recov_read,
    input logic job_valid,
    output logic job_ready,
    input anf_prog_job_t job,
    input logic erase_valid,
    output logic erase_ready,
    input anf_erase_job_t erase,
    input logic [$clog2(CFG.die_ops):0] ops_used,
    input logic [$clog2(CFG.die_ops/4):0] groups_used,
    input logic source_hazard,
    input logic die_hazard,
    input logic s1_fire,
    output anf_dsched_intake_t source,
    output logic look_capture,
    output logic s1_valid,
    output logic s1_fresh,
    output anf_dsched_intake_t s1
);

  localparam int unsigned OPS = CFG.die_ops;
  localparam int unsigned GROUPS = CFG.die_ops / 4;
  localparam int unsigned OP_IDX_W = $clog2(OPS);
  localparam int unsigned GROUP_IDX_W = $clog2(GROUPS);
  localparam int unsigned INTAKES = 4;
  // Ops and groups kept for recovery reads, one per recovery context
  localparam int unsigned RECOV_RESERVE = CFG.recov_contexts;

  logic [INTAKES-1:0] intake_valid;
  logic [INTAKES-1:0] intake_ready;
  logic [INTAKES-1:0][1:0] intake_index;
  logic intake_pick_valid;
  logic [1:0] intake_pick;
  logic others_room;
  // The slot field plays no part in the pool
  /* verilator lint_off UNUSEDSIGNAL */
  anf_ppa_t read_ppa;
  anf_ppa_t recov_ppa;
  /* verilator lint_on UNUSEDSIGNAL */
  anf_dsched_read_t host_payload;
  anf_dsched_read_t recov_payload;
  anf_dsched_intake_t arrival;
  anf_dsched_intake_t look;
  logic look_valid;
  logic look_take;
  logic relook;
  logic s1_load;

  // Host reads, jobs and erases leave the last ops and groups to recovery reads.
  // A failed host read holds its staging slot until its recovery read is
  // served, so a pool filled by host reads that wait for staging would stall.
  assign others_room = ops_used + (OP_IDX_W + 1)'(look_valid) + (OP_IDX_W + 1)'(s1_valid)
      < (OP_IDX_W + 1)'(OPS - RECOV_RESERVE)
      && groups_used + (GROUP_IDX_W + 1)'(look_valid) + (GROUP_IDX_W + 1)'(s1_valid)
      < (GROUP_IDX_W + 1)'(GROUPS - RECOV_RESERVE);
  assign intake_valid[INTAKE_READ] = enable && read_req_valid && others_room;
  assign intake_valid[INTAKE_JOB] = enable && job_valid && others_room;
  assign intake_valid[INTAKE_ERASE] = enable && erase_valid && others_room;
  assign intake_valid[INTAKE_RECOV] = enable && recov_read_valid;
  assign intake_index = {2'd3, 2'd2, 2'd1, 2'd0};

  anf_dsched_arb #(
      .T(logic [1:0]),
      .N(INTAKES)
  ) u_intake_arb (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(intake_valid),
      .in_ready(intake_ready),
      .in_data(intake_index),
      .out_valid(intake_pick_valid),
      .out_ready(look_take),
      .out_data(intake_pick)
  );

  assign read_req_ready = intake_ready[INTAKE_READ];
  assign job_ready = intake_ready[INTAKE_JOB];
  assign erase_ready = intake_ready[INTAKE_ERASE];
  assign recov_read_ready = intake_ready[INTAKE_RECOV];

  assign read_ppa = anf_ppa_t'(read_req.ppa);
  assign recov_ppa = anf_ppa_t'(recov_read.desc.ppa);

  // Build the pool payloads of both read sources
  always_comb begin
    host_payload             = '0;
    host_payload.req         = read_req;
    recov_payload            = '0;
    recov_payload.req.rclass = RC_RECOV;
    recov_payload.req.owner  = recov_read.desc.owner;
    recov_payload.req.lpn    = recov_read.desc.lpn;
    recov_payload.req.ppa    = recov_read.desc.ppa;
    recov_payload.stg_slot   = recov_read.desc.stg_slot;
    recov_payload.cw_index   = recov_read.desc.cw_index;
    recov_payload.parity     = recov_read.desc.parity;
    recov_payload.raw_only   = recov_read.desc.raw_only;
    recov_payload.peer       = recov_read.desc.peer;
  end

  // Build the entry of the picked request. A recovery read carries its read
  // setting.
  always_comb begin
    arrival.kind      = anf_dsched_intake_e'(intake_pick);
    arrival.rclass    = read_req.rclass;
    arrival.block     = read_ppa.block;
    arrival.page      = read_ppa.page;
    arrival.plane     = read_ppa.plane;
    arrival.slot      = read_ppa.slot;
    arrival.owner     = read_req.owner;
    arrival.offset    = '0;
    arrival.job       = job.job;
    arrival.job_ready = job.ready;
    if (anf_dsched_intake_e'(intake_pick) == INTAKE_RECOV) begin
      arrival.rclass = RC_RECOV;
      arrival.block  = recov_ppa.block;
      arrival.page   = recov_ppa.page;
      arrival.plane  = recov_ppa.plane;
      arrival.slot   = recov_ppa.slot;
      arrival.owner  = recov_read.desc.owner;
      arrival.offset = {recov_read.offset_valid, recov_read.offset};
    end
    unique case (anf_dsched_intake_e'(intake_pick))
      INTAKE_JOB: begin
        arrival.die     = DIE_W'(job.die);
        arrival.payload = PAYLOAD_W'(job);
      end
      INTAKE_ERASE: begin
        arrival.die     = DIE_W'(erase.die);
        arrival.payload = PAYLOAD_W'(erase);
      end
      INTAKE_RECOV: begin
        arrival.die     = DIE_W'(recov_ppa.die);
        arrival.payload = PAYLOAD_W'(recov_payload);
      end
      default: begin
        arrival.die     = DIE_W'(read_ppa.die);
        arrival.payload = PAYLOAD_W'(host_payload);
      end
    endcase
  end

  // Move entries from the arbiter to the look stage and on to s1. An entry in
  // s1 whose look may be stale takes the look stage for one cycle again.
  assign relook = s1_valid && !s1_fresh;
  assign s1_load = look_valid && !relook && (!s1_valid || s1_fire);
  assign look_take = !look_valid || s1_load;
  assign look_capture = s1_load || relook;
  assign source = relook ? s1 : look;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
      s1_valid   <= 1'b0;
      s1_fresh   <= 1'b0;
    end else begin
      if (look_take) begin
        look_valid <= intake_pick_valid;
      end
      if (look_capture) begin
        s1_fresh <= !source_hazard;
      end else begin
        s1_fresh <= s1_fresh && !die_hazard;
      end
      if (s1_load) begin
        s1_valid <= 1'b1;
      end else if (s1_fire) begin
        s1_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (look_take) begin
      look <= arrival;
    end
    if (s1_load) begin
      s1 <= look;
    end
  end

`ifndef SYNTHESIS
  // Check only once a reset has been seen, because a simulation that starts
  // from random flop values may run a few cycles before its first reset. The
  // initial value is for the checks only.
  logic reset_seen;

  initial begin
    reset_seen = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  fire_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      s1_fire |-> s1_valid && s1_fresh && !die_hazard);
  hold_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      read_req_valid && !read_req_ready |=> read_req_valid);
`endif

endmodule
