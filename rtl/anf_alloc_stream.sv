// Allocation stream

module anf_alloc_stream
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter anf_cfg_t    CFG    = ANF_CFG_FULL,
    parameter anf_stream_e STREAM = STREAM_HOST
) (
    input logic clk,
    input logic rst_n,
    input logic [TIMER_W-1:0] fill_timeout,
    input logic req_valid,
    output logic req_ready,
    input anf_alloc_req_t req,
    input logic realloc_valid,
    output logic realloc_ready,
    input anf_alloc_req_t realloc,
    input logic flush_valid,
    output logic flush_ready,
    output logic open_valid,
    input logic open_ready,
    input logic opened_valid,
    input logic [BLOCK_W-1:0] opened_block,
    input logic [CFG.channels*CFG.ces-1:0] opened_bad,
    output logic close_valid,
    input logic close_ready,
    output logic [BLOCK_W-1:0] block,
    input logic id_valid,
    input logic [JOB_W-1:0] id,
    output logic id_take,
    output logic slot_wr_valid,
    input logic slot_wr_grant,
    output logic [JOB_W-1:0] slot_wr_job,
    output logic [INDEX_W-1:0] slot_wr_index,
    output anf_alloc_req_t slot_wr_data,
    output logic job_valid,
    input logic job_ready,
    output logic [JOB_W-1:0] job_id,
    output anf_alloc_job_rec_t job_rec,
    output logic acc_open_valid,
    output logic acc_open_index,
    output logic [WL_W-1:0] acc_open_wordline,
    input logic member_done_valid,
    input logic member_done_acc,
    input logic parity_done_valid,
    input logic parity_done_acc,
    output logic parity_go_valid,
    input logic parity_go_ready,
    output anf_job_ref_t parity_go,
    output logic parity_go_drop,
    input logic grown_pending,
    input logic grown_valid,
    input logic [BLOCK_W-1:0] grown_block,
    input logic [DIE_W-1:0] grown_die,
    input logic seal_valid,
    input logic [BLOCK_W-1:0] lost_block,
    input logic [DIE_W-1:0] lost_die,
    output logic lost_hit,
    output logic [ACCS-1:0] lost,
    output logic [WL_W-1:0] lost_wordline,
    output logic [WL_W-1:0] first_wordline,
    output logic [WRITTEN_W-1:0] written
);

  localparam int unsigned DIES = CFG.channels * CFG.ces;
  localparam int unsigned DIE_IDX_W = $clog2(DIES);
  localparam int unsigned COUNT_W = $clog2(DIES + 1);
  localparam int unsigned BIT_W = $clog2(WL_W);
  localparam int unsigned WORDLINES = CFG.wordlines;
  localparam int unsigned MIN_MEMBERS = 2;

  typedef enum logic [3:0] {
    ST_EMPTY,
    ST_OPEN,
    ST_STRIPE,
    ST_COUNT,
    ST_CHECK,
    ST_MOD,
    ST_SCAN,
    ST_FIRST,
    ST_FILL,
    ST_PARITY,
    ST_CLOSE
  } state_e;

  typedef enum logic [1:0] {
    SRC_NONE,
    SRC_REALLOC,
    SRC_PAD,
    SRC_REQ
  } source_e;

  state_e                                            state;
  logic               [  BLOCK_W-1:0]                block_q;
  logic               [     DIES-1:0]                frozen;
  logic               [     DIES-1:0]                grown_mask;
  logic               [     DIES-1:0]                grown_bit;
  logic                                              grown_here;
  logic               [     DIES-1:0]                members;
  logic               [     DIES-1:0]                data_mask;
  logic               [     DIES-1:0]                above;
  logic               [     WL_W-1:0]                wordline;
  logic               [  COUNT_W-1:0]                count;
  logic               [  COUNT_W-1:0]                last_count;
  logic               [  COUNT_W-1:0]                parity_index;
  logic               [  COUNT_W-1:0]                scan_count;
  logic               [  COUNT_W-1:0]                remainder;
  logic               [    COUNT_W:0]                shifted;
  logic               [  COUNT_W-1:0]                remainder_next;
  logic               [    BIT_W-1:0]                mod_bit;
  logic               [DIE_IDX_W-1:0]                scan_die;
  logic               [DIE_IDX_W-1:0]                parity_die;
  logic               [DIE_IDX_W-1:0]                die;
  logic               [DIE_IDX_W-1:0]                next_die;
  logic                                              next_found;
  logic                                              acc;
  logic               [  INDEX_W-1:0]                index;
  logic               [  INDEX_W-1:0]                owners;
  logic               [  INDEX_W-1:0]                owners_next;
  logic               [    JOB_W-1:0]                open_job;
  logic                                              pad_active;
  logic                                              stripe_open;
  logic                                              stripe_pending;
  logic                                              open_fire;
  logic                                              restart;
  logic                                              seal_pending;
  logic               [WRITTEN_W-1:0]                written_q;
  logic               [  TIMER_W-1:0]                fill_timer;
  source_e                                           source;
  logic                                              fire;
  logic                                              last_slot;

  // Stripe records, one per accumulator
  logic               [     ACCS-1:0]                acc_busy;
  logic               [     ACCS-1:0]                acc_sealed;
  logic               [     ACCS-1:0]                acc_go_sent;
  logic               [     ACCS-1:0]                acc_ready;
  logic               [     ACCS-1:0][  COUNT_W-1:0] acc_pending;
  logic               [     ACCS-1:0][    JOB_W-1:0] acc_parity_job;
  logic               [     ACCS-1:0][     DIES-1:0] acc_members;
  logic               [     ACCS-1:0][DIE_IDX_W-1:0] acc_parity_die;
  logic               [     ACCS-1:0][  BLOCK_W-1:0] acc_block;
  logic               [     ACCS-1:0][     WL_W-1:0] acc_wordline;
  logic               [     ACCS-1:0]                acc_lost;
  logic               [     ACCS-1:0]                acc_drop;
  logic               [     ACCS-1:0]                lost_match;
  logic                                              go_valid;
  logic                                              go_acc;

  logic                                              job_out_valid;
  logic               [    JOB_W-1:0]                job_out_id;
  anf_alloc_job_rec_t                                job_out_rec;

  function automatic logic [DIE_IDX_W-1:0] lowest(logic [DIES-1:0] mask);
    logic [DIE_IDX_W-1:0] found;
    found = '0;
    for (int i = DIES - 1; i >= 0; i--) begin
      if (mask[i]) begin
        found = DIE_IDX_W'(i);
      end
    end
    return found;
  endfunction

  assign block = block_q;
  assign written = written_q;

  // Derive the data members of the stripe. A die with a grown defect gets no further slots, and
  // counts as XORed out for the rest of the stripe.
  assign data_mask = members & ~(DIES'(1) << parity_die) & ~grown_mask;
  assign above = data_mask & ~((DIES'(2) << die) - DIES'(1));
  assign grown_here = grown_block == block_q && state != ST_EMPTY && state != ST_OPEN;
  assign grown_bit = grown_valid && grown_here ? DIES'(1) << grown_die : '0;

  // Choose the members again when a die fails before the first slot of the stripe
  assign stripe_pending = state inside {ST_COUNT, ST_CHECK, ST_MOD, ST_SCAN, ST_FIRST}
      || (state == ST_FILL && !stripe_open);
  assign restart = stripe_pending && grown_valid && grown_here;

  // Give the first stripe that leaves out a die failing now
  always_comb begin
    if (!grown_here || state == ST_CLOSE) begin
      first_wordline = WL_W'(WORDLINES);
    end else if (state == ST_PARITY || (state == ST_FILL && stripe_open)) begin
      first_wordline = wordline + 1'b1;
    end else begin
      first_wordline = wordline;
    end
  end

  // Pick the slot source
  always_comb begin
    if (realloc_valid) begin
      source = SRC_REALLOC;
    end else if (pad_active && index != '0) begin
      source = SRC_PAD;
    end else if (req_valid) begin
      source = SRC_REQ;
    end else begin
      source = SRC_NONE;
    end
  end

  // Hold the first slot of a stripe while a grown defect of the superblock waits to be recorded,
  // so the record and the stripe agree on its members
  assign slot_wr_valid = state == ST_FILL && !job_out_valid && source != SRC_NONE
      && (index != '0 || id_valid) && (stripe_open || !(grown_pending && grown_block == block_q));
  assign fire = slot_wr_valid && slot_wr_grant;
  assign open_fire = fire && !stripe_open;
  assign slot_wr_job = (index == '0) ? id : open_job;
  assign slot_wr_index = index;
  assign last_slot = index == INDEX_W'(LAST_INDEX);

  always_comb begin
    case (source)
      SRC_REALLOC: slot_wr_data = realloc;
      SRC_REQ: slot_wr_data = req;
      default: begin
        slot_wr_data.owner = OWN_PAD;
        slot_wr_data.id    = '0;
        slot_wr_data.lpn   = LPN_PAD;
      end
    endcase
  end

  assign owners_next = ((index == '0) ? '0 : owners) + INDEX_W'(source != SRC_PAD && is_owner(
      slot_wr_data.owner
  ));
  assign realloc_ready = fire && source == SRC_REALLOC;
  assign req_ready = fire && source == SRC_REQ;
  // Take a flush once the writes ahead of it have slots, so the pad covers their wordline
  assign flush_ready = !pad_active && !req_valid;
  assign id_take = (fire && index == '0) || (state == ST_PARITY && !job_out_valid && id_valid);

  assign open_valid = state == ST_EMPTY && (req_valid || realloc_valid);
  // Close only after the last job has left, so its slots are counted before the superblock
  // shows as CLOSED
  assign close_valid = state == ST_CLOSE && !job_out_valid;
  assign acc_open_valid = open_fire;
  assign acc_open_index = acc;
  assign acc_open_wordline = wordline;

  assign job_valid = job_out_valid;
  assign job_id = job_out_id;
  assign job_rec = job_out_rec;

  // Take wordline mod count one bit per cycle, only when the member count changes
  assign shifted = {remainder, wordline[mod_bit]};
  assign remainder_next = (shifted >= {1'b0, count}) ? COUNT_W'(shifted - {1'b0, count})
      : COUNT_W'(shifted);

  // Walk the superblock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_EMPTY;
      block_q      <= '0;
      frozen       <= '0;
      grown_mask   <= '0;
      members      <= '0;
      wordline     <= '0;
      count        <= '0;
      last_count   <= '0;
      parity_index <= '0;
      scan_count   <= '0;
      remainder    <= '0;
      mod_bit      <= '0;
      scan_die     <= '0;
      parity_die   <= '0;
      die          <= '0;
      acc          <= 1'b1;
      index        <= '0;
      stripe_open  <= 1'b0;
      owners       <= '0;
      open_job     <= '0;
      seal_pending <= 1'b0;
      written_q    <= '0;
    end else begin
      if (seal_valid && grown_here) begin
        seal_pending <= 1'b1;
      end
      grown_mask <= grown_mask | grown_bit;
      case (state)
        ST_EMPTY: begin
          if (open_valid && open_ready) begin
            state <= ST_OPEN;
          end
        end
        ST_OPEN: begin
          if (opened_valid) begin
            block_q      <= opened_block;
            frozen       <= opened_bad;
            grown_mask   <= '0;
            wordline     <= '0;
            last_count   <= '0;
            parity_index <= '0;
            acc          <= ~acc;
            seal_pending <= 1'b0;
            written_q    <= '0;
            state        <= ST_STRIPE;
          end
        end
        // Close after the open stripes once the grown-defect table is full
        ST_STRIPE: begin
          if (seal_pending) begin
            state <= ST_CLOSE;
          end else if (!acc_busy[acc]) begin
            members <= ~(frozen | grown_mask | grown_bit);
            state   <= ST_COUNT;
          end
        end
        ST_COUNT: begin
          count <= COUNT_W'($countones(members));
          state <= ST_CHECK;
        end
        // Close a superblock that has lost all but one member
        ST_CHECK: begin
          scan_die   <= '0;
          scan_count <= '0;
          if (count < COUNT_W'(MIN_MEMBERS)) begin
            state <= ST_CLOSE;
          end else if (count != last_count) begin
            last_count <= count;
            remainder  <= '0;
            mod_bit    <= BIT_W'(WL_W - 1);
            state      <= ST_MOD;
          end else begin
            state <= ST_SCAN;
          end
        end
        ST_MOD: begin
          remainder <= remainder_next;
          if (mod_bit == '0) begin
            parity_index <= remainder_next;
            state        <= ST_SCAN;
          end
          mod_bit <= mod_bit - 1'b1;
        end
        ST_SCAN: begin
          if (members[scan_die]) begin
            if (scan_count == parity_index) begin
              parity_die <= scan_die;
              state      <= ST_FIRST;
            end
            scan_count <= scan_count + 1'b1;
          end
          scan_die <= scan_die + 1'b1;
        end
        ST_FIRST: begin
          die         <= lowest(members & ~(DIES'(1) << parity_die));
          index       <= '0;
          stripe_open <= 1'b0;
          state       <= ST_FILL;
        end
        ST_FILL: begin
          if (fire) begin
            stripe_open <= 1'b1;
            written_q <= WRITTEN_W'(wordline) + 1'b1;
            owners <= owners_next;
            if (index == '0) begin
              open_job <= id;
            end
            if (last_slot) begin
              index <= '0;
              if (next_found) begin
                die <= next_die;
              end else begin
                state <= ST_PARITY;
              end
            end else begin
              index <= index + 1'b1;
            end
          end
        end
        // Park the parity job on its die before any slot of the next wordline, so every die queue
        // stays in wordline order
        ST_PARITY: begin
          if (!job_out_valid && id_valid) begin
            if (wordline == WL_W'(WORDLINES - 1)) begin
              state <= ST_CLOSE;
            end else begin
              wordline     <= wordline + 1'b1;
              parity_index <= (parity_index + 1'b1 == count) ? '0 : parity_index + 1'b1;
              acc          <= ~acc;
              state        <= ST_STRIPE;
            end
          end
        end
        ST_CLOSE: begin
          if (close_ready) begin
            state <= ST_EMPTY;
          end
        end
        default: state <= ST_EMPTY;
      endcase

      // Pick the members again. The last count is cleared because a mod step cut short leaves
      // the parity index wrong.
      if (restart) begin
        last_count <= '0;
        state      <= ST_STRIPE;
      end
    end
  end

  // Look ahead to the next data die
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_die   <= '0;
      next_found <= 1'b0;
    end else begin
      next_die   <= lowest(above);
      next_found <= |above;
    end
  end

  // Emit jobs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_out_valid <= 1'b0;
      job_out_id    <= '0;
      job_out_rec   <= '0;
    end else begin
      if (job_out_valid && job_ready) begin
        job_out_valid <= 1'b0;
      end
      if (state == ST_FILL && fire && last_slot) begin
        job_out_valid        <= 1'b1;
        job_out_id           <= slot_wr_job;
        job_out_rec.kind     <= JOB_DATA;
        job_out_rec.stream   <= STREAM;
        job_out_rec.acc      <= acc;
        job_out_rec.die      <= DIE_W'(die);
        job_out_rec.block    <= block_q;
        job_out_rec.wordline <= wordline;
        job_out_rec.owners   <= owners_next;
      end
      if (state == ST_PARITY && !job_out_valid && id_valid) begin
        job_out_valid        <= 1'b1;
        job_out_id           <= id;
        job_out_rec.kind     <= JOB_PARITY;
        job_out_rec.stream   <= STREAM;
        job_out_rec.acc      <= acc;
        job_out_rec.die      <= DIE_W'(acc_parity_die[acc]);
        job_out_rec.block    <= block_q;
        job_out_rec.wordline <= wordline;
        job_out_rec.owners   <= '0;
      end
    end
  end

  // Pad on flush or fill timeout
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pad_active <= 1'b0;
      fill_timer <= '0;
    end else begin
      if (index == '0) begin
        fill_timer <= '0;
      end else if (!pad_active) begin
        fill_timer <= fill_timer + 1'b1;
      end
      if (flush_valid && flush_ready) begin
        pad_active <= 1'b1;
      end else if (index == '0) begin
        pad_active <= 1'b0;
      end else if (fill_timeout != '0 && fill_timer == fill_timeout) begin
        pad_active <= 1'b1;
      end
    end
  end

  // Track stripe members until parity
  always_comb begin
    for (int a = 0; a < ACCS; a++) begin
      acc_ready[a] = acc_busy[a] && acc_sealed[a] && acc_pending[a] == '0 && !acc_go_sent[a];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_busy       <= '0;
      acc_sealed     <= '0;
      acc_go_sent    <= '0;
      acc_pending    <= '0;
      acc_parity_job <= '0;
      acc_members    <= '0;
      acc_parity_die <= '0;
      acc_block      <= '0;
      acc_wordline   <= '0;
      acc_lost       <= '0;
      acc_drop       <= '0;
      go_valid       <= 1'b0;
      go_acc         <= 1'b0;
    end else begin
      for (int a = 0; a < ACCS; a++) begin
        if (open_fire && acc == 1'(a)) begin
          acc_members[a]    <= members;
          acc_parity_die[a] <= parity_die;
          acc_block[a]      <= block_q;
          acc_wordline[a]   <= wordline;
          acc_busy[a]       <= 1'b1;
          acc_sealed[a]     <= 1'b0;
          acc_go_sent[a]    <= 1'b0;
          acc_lost[a]       <= 1'b0;
          acc_drop[a]       <= 1'b0;
        end
        // Program the parity of a stripe sealed by a full grown-defect table unless its own
        // parity die failed, so every good die keeps its wordlines in order
        if (acc_busy[a] && acc_block[a] == grown_block
            && ((grown_valid && DIE_IDX_W'(grown_die) == acc_parity_die[a]) || seal_valid)) begin
          acc_lost[a] <= 1'b1;
        end
        if (acc_busy[a] && acc_block[a] == grown_block && grown_valid
            && DIE_IDX_W'(grown_die) == acc_parity_die[a]) begin
          acc_drop[a] <= 1'b1;
        end
        if (parity_done_valid && parity_done_acc == 1'(a)) begin
          acc_busy[a] <= 1'b0;
        end
        if (job_out_valid && job_ready && job_out_rec.acc == 1'(a)
            && job_out_rec.kind == JOB_PARITY) begin
          acc_sealed[a]     <= 1'b1;
          acc_parity_job[a] <= job_out_id;
        end
        if (go_valid && parity_go_ready && go_acc == 1'(a)) begin
          acc_go_sent[a] <= 1'b1;
        end
        acc_pending[a] <= acc_pending[a]
            + COUNT_W'(job_out_valid && job_ready && job_out_rec.acc == 1'(a)
                       && job_out_rec.kind == JOB_DATA)
            - COUNT_W'(member_done_valid && member_done_acc == 1'(a));
      end
      if (go_valid && parity_go_ready) begin
        go_valid <= 1'b0;
      end else if (!go_valid && |acc_ready) begin
        go_valid <= 1'b1;
        go_acc   <= !acc_ready[0];
      end
    end
  end

  assign parity_go_valid = go_valid;
  assign parity_go.job   = acc_parity_job[go_acc];
  assign parity_go_drop  = acc_drop[go_acc];
  assign lost            = acc_lost;

  // Find an open stripe whose parity die is the failing die
  always_comb begin
    for (int a = 0; a < ACCS; a++) begin
      lost_match[a] = acc_busy[a] && acc_block[a] == lost_block
          && DIE_W'(acc_parity_die[a]) == lost_die;
    end
    lost_hit = |lost_match;
    lost_wordline = (lost_match[0] && (!lost_match[1] || acc_wordline[0] < acc_wordline[1]))
        ? acc_wordline[0] : acc_wordline[1];
  end

`ifndef SYNTHESIS
  parity_after_members :
  assert property (@(posedge clk) disable iff (!rst_n)
      go_valid |-> acc_sealed[go_acc] && acc_pending[go_acc] == '0);
  no_member_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      member_done_valid |-> acc_busy[member_done_acc] && acc_pending[member_done_acc] != '0);
  parity_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      parity_done_valid |-> acc_busy[parity_done_acc] && acc_go_sent[parity_done_acc]);
  job_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job_id
  ) && $stable(
      job_rec
  ));
  go_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      parity_go_valid && !parity_go_ready |=> parity_go_valid && $stable(
      parity_go
  ));
  slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_FILL |-> index <= INDEX_W'(LAST_INDEX) && members[die] && die != parity_die);
  record_matches_stripe :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_FILL && stripe_open |-> acc_busy[acc] && acc_members[acc] == members
      && acc_parity_die[acc] == parity_die);
  pending_stripe_without_grown :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == ST_FILL && !stripe_open |-> (members & grown_mask) == '0 && !acc_busy[acc]);
`endif

endmodule
