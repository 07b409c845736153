// GC valid, erase and candidate tables

module anf_gc_counts
  import anf_pkg::*;
  import anf_gc_pkg::*;
#(
    parameter int unsigned BLOCKS  = 4096,
    parameter int unsigned SCORE_W = 25,
    parameter int unsigned VICTIMS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic walking,
    input logic [$clog2(BLOCKS)-1:0] walk_index,
    input anf_gc_count_op_e issue_op,
    input logic [$clog2(BLOCKS)-1:0] issue_old,
    input logic [$clog2(BLOCKS)-1:0] issue_new,
    input logic issue_old_map,
    input logic issue_new_map,
    input logic issue_range,
    input logic [63:0] issue_data,
    input logic closed_event,
    input logic [$clog2(BLOCKS)-1:0] closed_event_block,
    input logic closed_event_state,
    input logic idle_event,
    input logic [$clog2(BLOCKS)-1:0] idle_event_block,
    input logic idle_event_state,
    input logic [GC_READS_W:0] reads_entry,
    input logic [7:0] weight,
    input logic [VICTIMS-1:0] mark_valid,
    input logic [VICTIMS-1:0][$clog2(BLOCKS)-1:0] mark_block,
    output logic tbl_rsp_valid,
    output logic [63:0] tbl_rsp_data,
    output logic check_valid,
    output logic check_cand,
    output logic check_zero,
    output logic check_flagged,
    output logic check_parked,
    output logic leaf_valid,
    output logic [$clog2(BLOCKS)-1:0] leaf_index,
    output logic [1+SCORE_W+BLOCK_W-1:0] leaf_key
);

  localparam int unsigned ROW_W = $clog2(BLOCKS);
  localparam int unsigned VALID_W = GC_VALID_W;
  localparam int unsigned ERASE_W = GC_ERASE_W;
  localparam int unsigned READS_W = GC_READS_W;
  localparam int unsigned WEAR_W = ERASE_W + 8;

  // Count stage
  anf_gc_count_op_e               m_op;
  logic                           m_read;
  logic             [  ROW_W-1:0] m_old;
  logic             [  ROW_W-1:0] m_new;
  logic                           m_old_map;
  logic                           m_new_map;
  logic                           m_range;
  logic             [       63:0] m_data;
  logic             [VALID_W-1:0] inc_read_data;
  logic             [VALID_W-1:0] inc_copy_read_data;
  logic             [VALID_W-1:0] dec_read_data;
  logic             [ERASE_W-1:0] erase_read_data;
  logic                           parked_read_data;
  logic                           closed_read_data;
  logic                           idle_read_data;
  logic             [VALID_W-1:0] inc_now;
  logic             [VALID_W-1:0] inc_copy_now;
  logic             [VALID_W-1:0] dec_now;
  logic             [ERASE_W-1:0] erase_now;
  logic                           parked_now;
  logic                           inc_write;
  logic             [VALID_W-1:0] inc_next;
  logic                           dec_write;
  logic             [VALID_W-1:0] dec_next;
  logic             [VALID_W-1:0] inc_old;
  logic             [ERASE_W-1:0] erase_next;
  logic             [ERASE_W-1:0] wear_base;
  logic                           parked_next;

  // Last writes, for forwarding
  logic                           inc_last_valid;
  logic             [  ROW_W-1:0] inc_last_addr;
  logic             [VALID_W-1:0] inc_last_data;
  logic                           dec_last_valid;
  logic             [  ROW_W-1:0] dec_last_addr;
  logic             [VALID_W-1:0] dec_last_data;
  logic                           erase_last_valid;
  logic             [  ROW_W-1:0] erase_last_addr;
  logic             [ERASE_W-1:0] erase_last_data;
  logic                           parked_last_valid;
  logic             [  ROW_W-1:0] parked_last_addr;
  logic                           parked_last_data;

  // RAM write ports
  logic                           inc_ram_write;
  logic             [  ROW_W-1:0] inc_ram_addr;
  logic             [VALID_W-1:0] inc_ram_data;
  logic                           dec_ram_write;
  logic             [  ROW_W-1:0] dec_ram_addr;
  logic             [VALID_W-1:0] dec_ram_data;
  logic                           erase_ram_write;
  logic             [  ROW_W-1:0] erase_ram_addr;
  logic             [ERASE_W-1:0] erase_ram_data;
  logic                           parked_ram_write;
  logic             [  ROW_W-1:0] parked_ram_addr;
  logic                           parked_ram_data;
  logic                           closed_ram_write;
  logic             [  ROW_W-1:0] closed_ram_addr;
  logic                           closed_ram_data;
  logic                           idle_ram_write;
  logic             [  ROW_W-1:0] idle_ram_addr;
  logic                           idle_ram_data;

  // Score stages
  anf_gc_count_op_e               s_op;
  logic                           s_leaf;
  logic                           s_range;
  logic             [  ROW_W-1:0] s_addr;
  logic             [VALID_W-1:0] s_inc;
  logic             [VALID_W-1:0] s_dec;
  logic             [       15:0] s_wear_low;
  logic             [       15:0] s_wear_high;
  logic                           s_cand;
  logic                           s_marked;
  logic                           s_selected;
  logic             [ERASE_W-1:0] s_erase;
  logic                           s_parked;
  logic             [  READS_W:0] s_reads;
  logic             [VALID_W-1:0] s_valid_count;
  logic             [ WEAR_W-1:0] s_wear;
  logic                           s_zero;
  logic             [       63:0] rsp_data;
  logic             [VALID_W-1:0] t_valid_count;
  logic             [ WEAR_W-1:0] t_wear;
  logic                           t_cand;
  logic             [SCORE_W-1:0] t_score;

  // Register the operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_op      <= OP_NONE;
      m_old     <= '0;
      m_new     <= '0;
      m_old_map <= 1'b0;
      m_new_map <= 1'b0;
      m_range   <= 1'b0;
      m_data    <= '0;
    end else begin
      m_op      <= issue_op;
      m_old     <= issue_old;
      m_new     <= issue_new;
      m_old_map <= issue_old_map;
      m_new_map <= issue_new_map;
      m_range   <= issue_range;
      m_data    <= issue_data;
    end
  end

  assign m_read = issue_op != OP_NONE;

  // Read the tables
  anf_ram_1r1w #(
      .WIDTH(VALID_W),
      .DEPTH(BLOCKS)
  ) u_inc (
      .clk(clk),
      .write(inc_ram_write),
      .write_addr(inc_ram_addr),
      .write_data(inc_ram_data),
      .read(m_read),
      .read_addr(issue_new),
      .read_data(inc_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(VALID_W),
      .DEPTH(BLOCKS)
  ) u_inc_copy (
      .clk(clk),
      .write(inc_ram_write),
      .write_addr(inc_ram_addr),
      .write_data(inc_ram_data),
      .read(m_read),
      .read_addr(issue_old),
      .read_data(inc_copy_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(VALID_W),
      .DEPTH(BLOCKS)
  ) u_dec (
      .clk(clk),
      .write(dec_ram_write),
      .write_addr(dec_ram_addr),
      .write_data(dec_ram_data),
      .read(m_read),
      .read_addr(issue_old),
      .read_data(dec_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(ERASE_W),
      .DEPTH(BLOCKS)
  ) u_erase (
      .clk(clk),
      .write(erase_ram_write),
      .write_addr(erase_ram_addr),
      .write_data(erase_ram_data),
      .read(m_read),
      .read_addr(issue_old),
      .read_data(erase_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(BLOCKS)
  ) u_parked (
      .clk(clk),
      .write(parked_ram_write),
      .write_addr(parked_ram_addr),
      .write_data(parked_ram_data),
      .read(m_read),
      .read_addr(issue_old),
      .read_data(parked_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(BLOCKS)
  ) u_closed (
      .clk(clk),
      .write(closed_ram_write),
      .write_addr(closed_ram_addr),
      .write_data(closed_ram_data),
      .read(m_read),
      .read_addr(issue_old),
      .read_data(closed_read_data)
  );

  anf_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(BLOCKS)
  ) u_idle (
      .clk(clk),
      .write(idle_ram_write),
      .write_addr(idle_ram_addr),
      .write_data(idle_ram_data),
      .read(m_read),
      .read_addr(issue_old),
      .read_data(idle_read_data)
  );

  // Forward the write made while this operation read
  assign inc_now = (inc_last_valid && inc_last_addr == m_new) ? inc_last_data : inc_read_data;
  assign inc_copy_now = (inc_last_valid && inc_last_addr == m_old) ? inc_last_data
      : inc_copy_read_data;
  assign dec_now = (dec_last_valid && dec_last_addr == m_old) ? dec_last_data : dec_read_data;
  assign erase_now = (erase_last_valid && erase_last_addr == m_old) ? erase_last_data
      : erase_read_data;
  assign parked_now = (parked_last_valid && parked_last_addr == m_old) ? parked_last_data
      : parked_read_data;

  // Increment with a prefix AND per bit instead of a carry chain, because the
  // count arrives late from the RAM tile mux
  function automatic logic [VALID_W-1:0] plus_one(logic [VALID_W-1:0] value);
    logic [VALID_W-1:0] result;
    for (int i = 0; i < VALID_W; i++) begin
      result[i] = value[i] ^ (&(value | ~((VALID_W'(1) << i) - 1'b1)));
    end
    return result;
  endfunction

  // Count the update
  always_comb begin
    inc_write   = m_op == OP_VC && m_new_map;
    inc_next    = plus_one(inc_now);
    dec_write   = m_op == OP_VC && m_old_map;
    dec_next    = plus_one(dec_now);
    erase_next  = erase_now;
    parked_next = parked_now;
    case (m_op)
      OP_SET_VALID: begin
        inc_write = 1'b1;
        inc_next  = m_data[VALID_W-1:0];
        dec_write = 1'b1;
        dec_next  = '0;
      end
      OP_SET_ERASE: erase_next = m_data[ERASE_W-1:0];
      OP_SET_PARKED: parked_next = m_data[GC_PARKED_BIT];
      OP_PARK: parked_next = 1'b1;
      OP_ERASED: begin
        erase_next  = (erase_now == '1) ? erase_now : ERASE_W'(plus_one(VALID_W'(erase_now)));
        parked_next = 1'b0;
      end
      default: ;
    endcase
    inc_old = (inc_write && m_new == m_old) ? inc_next : inc_copy_now;
  end

  // Steer the write ports
  always_comb begin
    inc_ram_write    = inc_write;
    inc_ram_addr     = m_new;
    inc_ram_data     = inc_next;
    dec_ram_write    = dec_write;
    dec_ram_addr     = m_old;
    dec_ram_data     = dec_next;
    erase_ram_write  = m_op == OP_SET_ERASE || m_op == OP_ERASED;
    erase_ram_addr   = m_old;
    erase_ram_data   = erase_next;
    parked_ram_write = m_op == OP_SET_PARKED || m_op == OP_PARK || m_op == OP_ERASED;
    parked_ram_addr  = m_old;
    parked_ram_data  = parked_next;
    closed_ram_write = closed_event;
    closed_ram_addr  = closed_event_block;
    closed_ram_data  = closed_event_state;
    idle_ram_write   = idle_event;
    idle_ram_addr    = idle_event_block;
    idle_ram_data    = idle_event_state;
    if (walking) begin
      inc_ram_write    = 1'b1;
      inc_ram_addr     = walk_index;
      inc_ram_data     = '0;
      dec_ram_write    = 1'b1;
      dec_ram_addr     = walk_index;
      dec_ram_data     = '0;
      erase_ram_write  = 1'b1;
      erase_ram_addr   = walk_index;
      erase_ram_data   = '0;
      parked_ram_write = 1'b1;
      parked_ram_addr  = walk_index;
      parked_ram_data  = 1'b0;
      closed_ram_write = 1'b1;
      closed_ram_addr  = walk_index;
      closed_ram_data  = 1'b0;
      idle_ram_write   = 1'b1;
      idle_ram_addr    = walk_index;
      idle_ram_data    = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc_last_valid    <= 1'b0;
      inc_last_addr     <= '0;
      inc_last_data     <= '0;
      dec_last_valid    <= 1'b0;
      dec_last_addr     <= '0;
      dec_last_data     <= '0;
      erase_last_valid  <= 1'b0;
      erase_last_addr   <= '0;
      erase_last_data   <= '0;
      parked_last_valid <= 1'b0;
      parked_last_addr  <= '0;
      parked_last_data  <= 1'b0;
    end else begin
      inc_last_valid    <= inc_ram_write;
      inc_last_addr     <= inc_ram_addr;
      inc_last_data     <= inc_ram_data;
      dec_last_valid    <= dec_ram_write;
      dec_last_addr     <= dec_ram_addr;
      dec_last_data     <= dec_ram_data;
      erase_last_valid  <= erase_ram_write;
      erase_last_addr   <= erase_ram_addr;
      erase_last_data   <= erase_ram_data;
      parked_last_valid <= parked_ram_write;
      parked_last_addr  <= parked_ram_addr;
      parked_last_data  <= parked_ram_data;
    end
  end

  // Weigh the erase count as read or written. An erased superblock is FREE,
  // so its incremented count is scored again only once it is closed.
  assign wear_base = (m_op == OP_SET_ERASE) ? m_data[ERASE_W-1:0] : erase_now;

  // Multiply the erase count by the weight in two halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_op        <= OP_NONE;
      s_leaf      <= 1'b0;
      s_range     <= 1'b0;
      s_addr      <= '0;
      s_inc       <= '0;
      s_dec       <= '0;
      s_wear_low  <= '0;
      s_wear_high <= '0;
      s_cand      <= 1'b0;
      s_marked    <= 1'b0;
      s_erase     <= '0;
      s_parked    <= 1'b0;
      s_reads     <= '0;
    end else begin
      s_op <= m_op;
      s_leaf <= (m_op == OP_VC && m_old_map) || m_op == OP_REFRESH || m_op == OP_SET_VALID
          || m_op == OP_SET_ERASE || m_op == OP_SET_PARKED || m_op == OP_CHECK || m_op == OP_MARK
          || m_op == OP_PARK || m_op == OP_ERASED;
      s_range <= m_range;
      s_addr <= m_old;
      s_inc <= inc_old;
      s_dec <= dec_write ? dec_next : dec_now;
      s_wear_low <= wear_base[7:0] * weight;
      s_wear_high <= wear_base[15:8] * weight;
      s_cand <= closed_read_data && idle_read_data;
      s_marked <= m_op == OP_MARK;
      s_erase <= erase_next;
      s_parked <= parked_next;
      s_reads <= reads_entry;
    end
  end

  assign s_valid_count = s_inc - s_dec;
  assign s_zero = s_inc == s_dec;
  assign s_wear = {s_wear_high, 8'b0} + WEAR_W'(s_wear_low);

  // Answer window reads three cycles after the request
  always_comb begin
    rsp_data = '0;
    case (s_op)
      OP_GET_VALID: rsp_data[VALID_W-1:0] = s_valid_count;
      OP_GET_ERASE: rsp_data[ERASE_W-1:0] = s_erase;
      default: begin
        rsp_data[READS_W-1:0] = s_reads[READS_W-1:0];
        rsp_data[GC_FLAGGED_BIT] = s_reads[READS_W];
        rsp_data[GC_PARKED_BIT] = s_parked;
      end
    endcase
    if (!s_range) begin
      rsp_data = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rsp_valid <= 1'b0;
      tbl_rsp_data  <= '0;
    end else begin
      tbl_rsp_valid <= s_op == OP_GET_VALID || s_op == OP_GET_ERASE || s_op == OP_GET_READS;
      tbl_rsp_data  <= rsp_data;
    end
  end

  // A selected victim is no candidate until it is erased or parked
  always_comb begin
    s_selected = s_marked;
    for (int v = 0; v < VICTIMS; v++) begin
      if (mark_valid[v] && s_addr == mark_block[v]) begin
        s_selected = 1'b1;
      end
    end
  end

  // Score the superblock
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leaf_valid    <= 1'b0;
      leaf_index    <= '0;
      t_valid_count <= '0;
      t_wear        <= '0;
      t_cand        <= 1'b0;
    end else begin
      leaf_valid    <= s_leaf && !walking;
      leaf_index    <= s_addr;
      t_valid_count <= s_valid_count;
      t_wear        <= s_wear;
      t_cand        <= s_cand && (!s_parked || s_zero) && !s_selected;
    end
  end

  // Answer control checks with the state read for them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid   <= 1'b0;
      check_cand    <= 1'b0;
      check_zero    <= 1'b0;
      check_flagged <= 1'b0;
      check_parked  <= 1'b0;
    end else begin
      check_valid   <= s_op == OP_CHECK;
      check_cand    <= s_cand && (!s_parked || s_zero) && !s_selected;
      check_zero    <= s_zero;
      check_flagged <= s_reads[READS_W];
      check_parked  <= s_parked;
    end
  end

  assign t_score  = SCORE_W'(t_valid_count) + SCORE_W'(t_wear);
  assign leaf_key = {!t_cand, t_score, BLOCK_W'(leaf_index)};

`ifndef SYNTHESIS
  no_valid_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_op == OP_VC && m_old_map |-> inc_copy_now != dec_now || (inc_write && m_new == m_old));
`endif

endmodule
