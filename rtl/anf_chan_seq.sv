// Channel bus sequencer

module anf_chan_seq
  import anf_pkg::*;
  import anf_chan_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk,
    input logic rst_n,
    input anf_onfi_timing_t onfi,
    input logic suspend_valid,
    output logic suspend_ready,
    input anf_chan_plan_t suspend_plan,
    input logic short_valid,
    output logic short_ready,
    input anf_chan_plan_t short_plan,
    input logic long_valid,
    output logic long_ready,
    input anf_chan_plan_t long_plan,
    input anf_chan_feat_table_t feat_table,
    output logic done_valid,
    input logic done_ready,
    output anf_chan_done_t done,
    input logic prog_valid,
    output logic prog_ready,
    input anf_cw_beat_t prog,
    output logic raw_desc_valid,
    input logic raw_desc_ready,
    output anf_cw_desc_t raw_desc,
    input logic credit_ok,
    output logic raw_issue,
    output logic capture_issue,
    input logic capture_valid,
    output logic capture_take,
    input logic [PHY_W-1:0] capture_data,
    output logic busy,
    output logic follow_held,
    output logic parked_held,
    output logic phy_tx_valid,
    output anf_phy_tx_t phy_tx
);

  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(BEATS_PER_CW - 1);
  localparam logic [2:0] CW_COUNT = 3'(CW_PER_SLOT);
  localparam logic [2:0] ADDR_COLUMN_FIRST = 3'd0;
  localparam logic [2:0] ADDR_ROW_FIRST = 3'd2;
  localparam logic [2:0] ADDR_ROW_LAST = 3'd4;
  localparam logic [2:0] ADDR_FEAT_INDEX = 3'd5;
  typedef enum logic [3:0] {
    S_IDLE      = 4'd0,
    S_FEAT_CMD  = 4'd1,
    S_FEAT_ADDR = 4'd2,
    S_FEAT_DATA = 4'd3,
    S_PREFIX    = 4'd4,
    S_OPCODE    = 4'd5,
    S_ADDR      = 4'd6,
    S_CONFIRM   = 4'd7,
    S_DATA_IN   = 4'd8,
    S_DATA_OUT  = 4'd9,
    S_CAPTURE   = 4'd10,
    S_DONE      = 4'd11
  } seq_state_e;

  // Data step of a command
  function automatic seq_state_e data_state(anf_chan_data_e mode);
    case (mode)
      DATA_PROG, DATA_FEAT, DATA_DROP: return S_DATA_IN;
      DATA_RAW, DATA_CAPTURE: return S_DATA_OUT;
      default: return S_DONE;
    endcase
  endfunction

  // First bus step of a command, after any SET FEATURES
  function automatic seq_state_e start_state(logic prefix_en, logic opcode_en,
                                             anf_chan_data_e mode);
    if (prefix_en) begin
      return S_PREFIX;
    end
    if (opcode_en) begin
      return S_OPCODE;
    end
    return data_state(mode);
  endfunction

  seq_state_e                                state;
  seq_state_e                                next_state;
  anf_chan_plan_t                            active;
  logic                                      pass;
  logic           [          1:0]            feat_level;
  logic           [          2:0]            addr_index;
  logic           [   BEAT_W-1:0]            beat;
  logic           [          2:0]            out_cw;
  logic           [          2:0]            desc_count;
  logic                                      streaming;
  logic           [    PHY_W-1:0]            captured;

  logic                                      gap_clear;
  logic                                      ccs_clear;
  logic                                      frame_hit;
  logic                                      idle_ready;
  logic                                      start;
  logic                                      short_start;
  logic                                      suspend_start;
  logic                                      any_short;
  logic                                      long_start;
  anf_chan_plan_t                            plan;
  logic           [ COLUMN_W-1:0]            addr_column;
  logic                                      emit;
  anf_phy_kind_e                             emit_kind;
  logic           [    PHY_W-1:0]            emit_data;
  logic                                      gap_load;
  anf_chan_gap_e                             gap_select;
  logic                                      out_start_ok;
  logic                                      out_blocked;
  logic                                      beat_last;
  logic                                      in_last;
  logic                                      prog_take;
  logic                                      desc_take;
  logic                                      raw_mode;
  logic           [          7:0]            addr_byte;
  logic           [    ROW_W-1:0]            row;
  logic           [    PHY_W-1:0]            feat_word;
  logic                                      pass_next;
  logic                                      addr_first_set;
  logic           [          2:0]            addr_first;
  logic                                      feat_clear;

  // Next slot of the same page register, moved without a new column change
  logic                                      follow_valid;
  anf_chan_plan_t                            follow;
  logic                                      follow_desc;
  logic                                      follow_match;
  logic                                      follow_take;
  logic                                      follow_offer;
  logic                                      follow_start;
  logic                                      switch_ready;
  logic           [          2:0]            cw_total;
  logic           [          2:0]            cw_last;
  logic                                      switch_slot;
  logic                                      queued_out;
  logic                                      ccs_covers_rr;
  logic                                      stream_open;
  logic                                      follow_fresh;
  logic                                      pointer_kept;
  logic                                      rhw_owed;

  // Data out stopped between codewords for another die's suspend
  logic                                      stop_ok;
  logic                                      stop_waiting;
  logic                                      stop;
  logic           [          2:0]            stop_cw;
  logic                                      stop_used;
  logic                                      parked_valid;
  logic                                      parked_fresh;
  anf_chan_plan_t                            parked;
  logic           [ COLUMN_W-1:0]            parked_column;
  logic                                      resume_start;

  // Short command inside the column change gap
  logic                                      dout_last;
  logic                                      ccs_short_fits;
  logic                                      ccs_short_start;
  logic                                      parked_open;

  assign busy = state != S_IDLE;
  assign follow_held = follow_valid;
  assign parked_held = parked_valid;
  assign raw_mode = active.data_mode == DATA_RAW;

  // A recovery data out moves one codeword, every other data out a whole slot
  assign cw_total = active.single_cw ? 3'd1 : CW_COUNT;
  assign cw_last = cw_total - 3'd1;

  // A data out of the next slot on the same die and page register continues
  // the running one. Its words follow without a column change, so the die reads
  // on from its column pointer and the codewords stay in one stream.
  assign follow_match = long_plan.op == CH_DATA_OUT && active.op == CH_DATA_OUT
      && !long_plan.single_cw && !active.single_cw && long_plan.ce == active.ce
      && long_plan.row == active.row && long_plan.column == active.column + COLUMN_W'(SLOT_BYTES)
      && long_plan.feat_mask == '0;
  assign follow_take = long_valid && !follow_valid && state == S_DATA_OUT && raw_mode && follow_match;

  // A pending short command ends the slot instead of the switch to the next one
  assign any_short = short_valid || suspend_valid;
  assign switch_ready = follow_valid && done_ready && beat_last && out_cw == cw_last && !any_short;
  assign switch_slot = raw_issue && switch_ready;
  assign queued_out = long_valid && long_plan.op == CH_DATA_OUT && ccs_covers_rr && !any_short;

  // Stop a data out for a suspend of another die, once per slot, after a
  // codeword or while it waits to start one. A descriptor on offer is let go
  // first, so it is never withdrawn.
  assign stop_ok = raw_mode && beat_last && out_cw != cw_last && !stop_used && suspend_valid
      && (!raw_desc_valid || raw_desc_ready);
  assign stop_waiting = state == S_DATA_OUT && raw_mode && beat == '0 && !stop_used
      && suspend_valid && (!raw_desc_valid || raw_desc_ready);
  assign stop = raw_issue ? stop_ok : stop_waiting;
  assign stop_cw = raw_issue ? out_cw + 3'd1 : out_cw;

  // Suspends go first, then other short commands, except that a stopped data
  // out resumes right after the suspend it stopped for
  assign idle_ready = state == S_IDLE && done_ready;
  assign resume_start = idle_ready && parked_valid && (!parked_fresh || !suspend_valid);
  assign suspend_start = idle_ready && suspend_valid && !(parked_valid && !parked_fresh);
  assign short_start = idle_ready && short_valid && !suspend_valid && !parked_valid;
  assign follow_start = idle_ready && !any_short && !parked_valid && follow_valid;
  assign long_start = idle_ready && !any_short && !parked_valid && !follow_valid && long_valid;
  assign start = suspend_start || short_start || long_start;
  assign plan = suspend_start ? suspend_plan : short_start ? short_plan : long_plan;

  // Let another die's short command without a data phase go between a data
  // out's column change and its first word. Its end gap then runs inside
  // T_CCS, and the first codeword waits for the frame.
  assign ccs_short_fits = short_plan.ce != active.ce && short_plan.feat_mask == '0
      && short_plan.data_mode == DATA_NONE;
  assign ccs_short_start = state == S_DATA_OUT && raw_mode && beat == '0 && out_cw == '0
      && !dout_last && short_valid && !suspend_valid && !parked_valid && done_ready
      && ccs_short_fits && (!raw_desc_valid || raw_desc_ready);

  assign suspend_ready = suspend_start;
  assign short_ready = short_start || ccs_short_start;
  assign long_ready = long_start || follow_take;

  // Pick the lowest pending feature level
  always_comb begin
    feat_level = 2'd0;
    for (int level = LEVELS - 1; level >= 0; level--) begin
      if (active.feat_mask[level]) begin
        feat_level = 2'(level);
      end
    end
  end

  // An offset read writes only its own level, a plain read only restores
  assign feat_word = {4{active.offset_en ? feat_table.offset_values[feat_level][active.offset_step]
      : feat_table.default_level}};

  // Select address byte
  always_comb begin
    row = active.row | (ROW_W'(pass) << ROW_PLANE_BIT);
    case (addr_index)
      3'd0: addr_byte = addr_column[7:0];
      3'd1: addr_byte = addr_column[15:8];
      3'd2: addr_byte = row[7:0];
      3'd3: addr_byte = row[15:8];
      3'd4: addr_byte = row[23:16];
      default: addr_byte = active.feat_byte;
    endcase
    case (active.addr_mode)
      ADDR_ROW:  addr_first = ADDR_ROW_FIRST;
      ADDR_FEAT: addr_first = ADDR_FEAT_INDEX;
      default:   addr_first = ADDR_COLUMN_FIRST;
    endcase
  end

  // Data out may start a codeword only with its descriptor accepted
  assign out_start_ok = desc_count > out_cw && ((streaming && stream_open) || frame_hit);
  assign beat_last = beat == BEAT_LAST;
  assign in_last = active.data_mode == DATA_FEAT || beat == BEAT_LAST;

  // Descriptor runs at most one codeword ahead of the data, into the following slot too
  assign follow_offer = busy && raw_mode && follow_valid && !follow_desc && desc_count == cw_total
      && out_cw == cw_last && beat != '0;
  assign raw_desc_valid = (busy && raw_mode && desc_count != cw_total
      && (desc_count == out_cw || (desc_count == out_cw + 3'd1 && beat != '0))) || follow_offer;
  assign desc_take = raw_desc_valid && raw_desc_ready;
  always_comb begin
    raw_desc = follow_offer ? follow.desc : active.desc;
    raw_desc.cw_index = follow_offer ? 2'd0 : active.single_cw ? active.desc.cw_index : desc_count[1:0];
  end

  assign prog_ready = state == S_DATA_IN && active.data_mode inside {DATA_PROG, DATA_DROP} && gap_clear;
  assign prog_take = prog_valid && prog_ready;

  // Walk the command
  always_comb begin
    next_state     = state;
    emit           = 1'b0;
    emit_kind      = PHY_CMD;
    emit_data      = '0;
    gap_load       = 1'b0;
    gap_select     = GAP_NONE;
    out_blocked    = 1'b0;
    capture_take   = 1'b0;
    pass_next      = pass;
    addr_first_set = 1'b0;
    feat_clear     = 1'b0;
    done_valid     = 1'b0;
    case (state)
      S_IDLE: begin
        // A slot that follows straight on owes no gap. One behind other dies'
        // short commands reads on from the die's column pointer after their
        // end gap, on the frame. A stopped data out starts with a column change.
        if (follow_start) begin
          next_state = (follow_fresh || pointer_kept) ? S_DATA_OUT : S_OPCODE;
          pass_next  = 1'b0;
          if (follow_fresh) begin
            gap_load   = 1'b1;
            gap_select = GAP_NONE;
          end
        end else if (resume_start) begin
          next_state = parked_open ? S_DATA_OUT : S_OPCODE;
          pass_next  = 1'b0;
        end else if (start) begin
          next_state = (plan.feat_mask != '0) ? S_FEAT_CMD :
              start_state(plan.prefix_en, plan.opcode_en, plan.data_mode);
          pass_next = 1'b0;
          if (rhw_owed) begin
            gap_load   = 1'b1;
            gap_select = GAP_RHW;
          end
        end
      end

      S_FEAT_CMD: begin
        if (gap_clear) begin
          emit       = 1'b1;
          emit_data  = PHY_W'(OPC_SET_FEAT);
          next_state = S_FEAT_ADDR;
        end
      end

      S_FEAT_ADDR: begin
        if (gap_clear) begin
          emit       = 1'b1;
          emit_kind  = PHY_ADDR;
          emit_data  = PHY_W'(feat_table.feat_addr[feat_level]);
          gap_load   = 1'b1;
          gap_select = GAP_ADL;
          next_state = S_FEAT_DATA;
        end
      end

      S_FEAT_DATA: begin
        if (gap_clear) begin
          emit       = 1'b1;
          emit_kind  = PHY_DIN;
          emit_data  = feat_word;
          gap_load   = 1'b1;
          gap_select = GAP_FEAT;
          feat_clear = 1'b1;
          if ((active.feat_mask & ~(LEVELS'(1) << feat_level)) != '0) begin
            next_state = S_FEAT_CMD;
          end else begin
            next_state = start_state(active.prefix_en, active.opcode_en, active.data_mode);
          end
        end
      end

      S_PREFIX: begin
        if (gap_clear) begin
          emit       = 1'b1;
          emit_data  = PHY_W'(active.prefix);
          next_state = S_OPCODE;
        end
      end

      S_OPCODE: begin
        if (gap_clear) begin
          emit = 1'b1;
          emit_data = PHY_W'(active.opcode);
          if (active.addr_mode != ADDR_NONE) begin
            next_state     = S_ADDR;
            addr_first_set = 1'b1;
          end else if (active.data_mode == DATA_NONE) begin
            gap_load   = 1'b1;
            gap_select = active.end_gap;
            next_state = S_DONE;
          end else begin
            gap_load   = 1'b1;
            gap_select = active.data_gap;
            next_state = data_state(active.data_mode);
          end
        end
      end

      S_ADDR: begin
        if (gap_clear) begin
          emit      = 1'b1;
          emit_kind = PHY_ADDR;
          emit_data = PHY_W'(addr_byte);
          if (addr_index == ADDR_ROW_LAST || addr_index == ADDR_FEAT_INDEX) begin
            if (active.confirm_en && !active.confirm_after_data) begin
              next_state = S_CONFIRM;
            end else if (active.data_mode == DATA_NONE) begin
              gap_load   = 1'b1;
              gap_select = active.end_gap;
              next_state = S_DONE;
            end else begin
              gap_load   = 1'b1;
              gap_select = active.data_gap;
              next_state = data_state(active.data_mode);
            end
          end
        end
      end

      S_CONFIRM: begin
        if (gap_clear) begin
          emit      = 1'b1;
          emit_data = PHY_W'(active.confirm[pass]);
          gap_load  = 1'b1;
          if (active.multi_plane && !pass) begin
            gap_select = GAP_DBSY;
            pass_next  = 1'b1;
            next_state = active.prefix_en ? S_PREFIX : S_OPCODE;
          end else if (active.confirm_after_data || active.data_mode == DATA_NONE) begin
            gap_select = active.end_gap;
            next_state = S_DONE;
          end else begin
            gap_select = active.data_gap;
            next_state = data_state(active.data_mode);
          end
        end
      end

      S_DATA_IN: begin
        if (gap_clear && (active.data_mode == DATA_FEAT || prog_valid)) begin
          emit      = active.data_mode != DATA_DROP;
          emit_kind = PHY_DIN;
          emit_data = (active.data_mode == DATA_FEAT) ? active.din_word : prog.data;
          if (in_last) begin
            if (active.confirm_en && active.confirm_after_data) begin
              next_state = S_CONFIRM;
            end else begin
              gap_load   = 1'b1;
              gap_select = active.end_gap;
              next_state = S_DONE;
            end
          end
        end
      end

      S_DATA_OUT: begin
        if (ccs_short_start) begin
          next_state = start_state(short_plan.prefix_en, short_plan.opcode_en,
                                   short_plan.data_mode);
          pass_next  = 1'b0;
          gap_load   = 1'b1;
          gap_select = GAP_NONE;
        end else if (!raw_mode) begin
          if (gap_clear) begin
            emit       = 1'b1;
            emit_kind  = PHY_DOUT;
            gap_load   = 1'b1;
            gap_select = active.end_gap;
            next_state = S_CAPTURE;
          end
        end else if (gap_clear && ccs_clear && credit_ok && (beat != '0 || out_start_ok)) begin
          emit      = 1'b1;
          emit_kind = PHY_DOUT;
          if (stop_ok) begin
            gap_load   = 1'b1;
            gap_select = active.end_gap;
            next_state = S_IDLE;
          end else if (beat_last && out_cw == cw_last) begin
            if (switch_ready) begin
              done_valid = 1'b1;
            end else if (follow_valid && !any_short) begin
              next_state = S_DONE;
            end else begin
              gap_load   = 1'b1;
              gap_select = active.end_gap;
              next_state = S_DONE;
            end
          end
        end else if (stop_waiting) begin
          gap_load   = 1'b1;
          gap_select = GAP_RHW;
          next_state = S_IDLE;
        end else begin
          out_blocked = gap_clear && beat == '0;
        end
      end

      S_CAPTURE: begin
        if (capture_valid) begin
          capture_take = 1'b1;
          next_state   = S_DONE;
        end
      end

      S_DONE: begin
        if (gap_clear) begin
          done_valid = 1'b1;
          if (done_ready) begin
            next_state = S_IDLE;
          end
        end
      end

      default: next_state = S_IDLE;
    endcase
  end

  assign raw_issue     = emit && emit_kind == PHY_DOUT && raw_mode;
  assign capture_issue = emit && emit_kind == PHY_DOUT && !raw_mode;

  // Report the finished command
  always_comb begin
    done.op        = active.op;
    done.ce        = active.ce;
    done.status    = '0;
    done.feat_data = '0;
    if (active.data_mode == DATA_CAPTURE) begin
      done.status    = captured[7:0];
      done.feat_data = captured;
    end
  end

  // Time gaps, frames and streams
  anf_chan_timer #(
      .CHANNEL(CHANNEL)
  ) u_timer (
      .clk(clk),
      .rst_n(rst_n),
      .onfi(onfi),
      .gap_load(gap_load),
      .gap_select(gap_select),
      .raw_issue(raw_issue),
      .gap_clear(gap_clear),
      .ccs_clear(ccs_clear),
      .frame_hit(frame_hit),
      .stream_open(stream_open),
      .ccs_covers_rr(ccs_covers_rr)
  );

  // Step the command state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= S_IDLE;
      active     <= '0;
      addr_column <= '0;
      pass       <= 1'b0;
      addr_index <= '0;
      beat       <= '0;
      out_cw     <= '0;
      desc_count <= '0;
      streaming  <= 1'b0;
      captured   <= '0;
    end else begin
      state <= next_state;
      pass  <= pass_next;

      // A short command leaves the data-out counters alone, so a stopped data
      // out takes them up again
      if (start) begin
        active      <= plan;
        addr_column <= plan.column;
      end else if (follow_start) begin
        active      <= follow;
        addr_column <= follow.column;
      end else if (resume_start) begin
        active      <= parked;
        addr_column <= parked_column;
      end else if (ccs_short_start) begin
        active      <= short_plan;
        addr_column <= short_plan.column;
      end else if (feat_clear) begin
        active.feat_mask[feat_level] <= 1'b0;
      end
      if (long_start || follow_start) begin
        beat       <= '0;
        out_cw     <= '0;
        desc_count <= long_start ? '0 : 3'(follow_desc);
      end
      if (short_start || suspend_start || follow_start || resume_start || ccs_short_start) begin
        streaming <= 1'b0;
      end

      if (addr_first_set) begin
        addr_index <= addr_first;
      end else if (state == S_ADDR && emit) begin
        addr_index <= addr_index + 3'd1;
      end

      if (prog_take || raw_issue) begin
        beat <= (beat == BEAT_LAST) ? '0 : beat + 1'b1;
      end
      if (switch_slot) begin
        active     <= follow;
        out_cw     <= '0;
        desc_count <= 3'(follow_desc || (follow_offer && desc_take));
      end else begin
        if (raw_issue && beat_last) begin
          out_cw <= out_cw + 3'd1;
        end
        if (desc_take && !follow_offer) begin
          desc_count <= desc_count + 3'd1;
        end
      end

      // Keep the stream between the codewords of one data out, into a following
      // slot, and into a data out that was already queued when this one ended
      if (raw_issue && beat_last) begin
        streaming <= !stop && (out_cw != cw_last || switch_slot || (queued_out && !follow_valid));
      end else if (out_blocked) begin
        streaming <= 1'b0;
      end

      if (capture_take) begin
        captured <= capture_data;
      end
    end
  end

  // Hold the following slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_valid <= 1'b0;
      follow_desc  <= 1'b0;
      follow       <= '0;
    end else begin
      if (follow_take) begin
        follow_valid <= 1'b1;
        follow_desc  <= 1'b0;
        follow       <= plan;
      end else if (switch_slot || follow_start) begin
        follow_valid <= 1'b0;
        follow_desc  <= 1'b0;
      end else if (follow_offer && desc_take) begin
        follow_desc <= 1'b1;
      end
    end
  end

  // Hold a stopped data out until its suspend has gone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked_valid  <= 1'b0;
      parked_fresh  <= 1'b0;
      parked        <= '0;
      parked_column <= '0;
      parked_open   <= 1'b0;
      stop_used     <= 1'b0;
      follow_fresh  <= 1'b0;
      pointer_kept  <= 1'b0;
      rhw_owed      <= 1'b0;
      dout_last     <= 1'b0;
    end else begin
      if (stop) begin
        parked_valid  <= 1'b1;
        parked_fresh  <= 1'b1;
        parked        <= active;
        parked_column <= active.column + COLUMN_W'(CW_BYTES) * COLUMN_W'(stop_cw);
        parked_open   <= 1'b0;
      end else if (ccs_short_start) begin
        parked_valid <= 1'b1;
        parked_fresh <= 1'b1;
        parked       <= active;
        parked_open  <= 1'b1;
      end else if (resume_start) begin
        parked_valid <= 1'b0;
      end
      if (suspend_start) begin
        parked_fresh <= 1'b0;
      end

      if (stop) begin
        stop_used <= 1'b1;
      end else if (long_start || follow_start || switch_slot) begin
        stop_used <= 1'b0;
      end

      // A following slot continues without a column change only when no other
      // word was sent since the slot before it ended
      if (raw_issue && beat_last && out_cw == cw_last) begin
        follow_fresh <= 1'b1;
      end else if (start) begin
        follow_fresh <= 1'b0;
      end

      // Keep the column pointer of the ended slot while only other dies' short
      // commands go on the bus
      if (raw_issue && beat_last && out_cw == cw_last && !switch_slot) begin
        pointer_kept <= 1'b1;
      end else if (stop || long_start || resume_start || follow_start
          || (start && plan.ce == follow.ce)) begin
        pointer_kept <= 1'b0;
      end

      // The last word of a slot loads no gap when the next slot may follow
      if (emit) begin
        rhw_owed <= emit_kind == PHY_DOUT && raw_mode && beat_last && !gap_load;
      end else if (gap_load) begin
        rhw_owed <= 1'b0;
      end
      if (emit) begin
        dout_last <= emit_kind == PHY_DOUT;
      end
    end
  end

  // Drive the PHY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_tx_valid <= 1'b0;
      phy_tx       <= '0;
    end else begin
      phy_tx_valid <= emit;
      if (emit) begin
        phy_tx.kind <= emit_kind;
        phy_tx.ce   <= active.ce;
        phy_tx.data <= emit_data;
      end
    end
  end

`ifndef SYNTHESIS
  no_word_in_gap :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> gap_clear);
  follow_behind_data_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      follow_valid && !parked_valid && !(state inside {S_DATA_OUT, S_DONE, S_IDLE})
      |-> !follow_fresh);
  follow_behind_other_dies :
  assert property (@(posedge clk) disable iff (!rst_n)
      follow_valid && (short_start || suspend_start) |-> plan.ce != follow.ce);
  stop_for_other_die :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> suspend_plan.ce != active.ce);
  ccs_short_other_die :
  assert property (@(posedge clk) disable iff (!rst_n)
      ccs_short_start |-> short_plan.ce != active.ce && !stop_waiting);
  ccs_short_after_command :
  assert property (@(posedge clk) disable iff (!rst_n) ccs_short_start |-> !rhw_owed && !dout_last);
  open_parked_data_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      parked_valid && parked_open |-> parked.op == CH_DATA_OUT && parked.data_mode == DATA_RAW);
  resume_after_suspend :
  assert property (@(posedge clk) disable iff (!rst_n) short_start |-> !parked_valid);
  one_stop_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !parked_valid);
  switch_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n) switch_slot |=> streaming);
  dout_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) raw_issue |-> desc_count > out_cw);
  dout_credit :
  assert property (@(posedge clk) disable iff (!rst_n) raw_issue |-> credit_ok);
  dout_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) raw_issue |-> out_cw < CW_COUNT);
  prog_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) prog_take |-> prog.last == beat_last);
  done_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> done_ready);
  desc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_desc_valid && !raw_desc_ready |=> raw_desc_valid && $stable(
      raw_desc
  ));
  aligned_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      raw_issue && beat == '0 && !streaming |-> frame_hit);
`endif

endmodule
