// Register block

module anf_regs
  import anf_pkg::*;
#(
    parameter anf_cfg_t CFG = ANF_CFG_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [APB_ADDR_W-1:0] s_apb_paddr,
    input logic [31:0] s_apb_pwdata,
    input logic [3:0] s_apb_pstrb,
    input logic [2:0] s_apb_pprot,
    output logic [31:0] s_apb_prdata,
    output logic s_apb_pready,
    output logic s_apb_pslverr,
    output anf_policy_t policy,
    output logic tbl_wr_valid,
    output anf_tbl_wr_t tbl_wr,
    output logic tbl_rd_valid,
    output anf_tbl_rd_t tbl_rd,
    input logic [TBL_SOURCES-1:0] tbl_rsp_valid,
    input logic [TBL_SOURCES-1:0][63:0] tbl_rsp_data,
    input anf_events_t events,
    input logic level2_attempt,
    input logic level2_success,
    input logic sweep_attempt,
    input logic sweep_success,
    input logic soft_attempt,
    input logic soft_success,
    input logic rebuild_attempt,
    input logic rebuild_success,
    input logic block_ready,
    input logic map_clean_busy,
    input logic grown_full_event,
    input logic [BLOCK_W:0] free_count,
    input anf_gc_status_t gc_status,
    output logic irq
);

  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned EVENT_KINDS = $bits(anf_events_t);
  localparam int unsigned CYCLE_W = 48;
  localparam int unsigned CYCLE_HI_W = CYCLE_W - 32;
  localparam int unsigned TBL_INDEX_W = 16;
  localparam int unsigned INT_BITS = 11;
  localparam int unsigned INT_CLEAN_DONE = 8;
  localparam int unsigned INT_READY = 9;
  localparam int unsigned INT_GROWN_FULL = 10;
  localparam logic [31:0] BLOCK_ID = 32'h414E_4601;

  // Addresses of registers with side effects or outside the plain set
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_GEOMETRY0 = 16'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_GEOMETRY1 = 16'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMAND = 16'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_CYCLE_LO = 16'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_CYCLE_HI = 16'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_GC_STATUS = 16'h074;
  localparam logic [APB_ADDR_W-1:0] ADDR_GC_COUNT = 16'h078;
  localparam logic [APB_ADDR_W-1:0] ADDR_TBL_INDEX = 16'h104;
  localparam logic [APB_ADDR_W-1:0] ADDR_TBL_DATA_LO = 16'h108;
  localparam logic [APB_ADDR_W-1:0] ADDR_TBL_DATA_HI = 16'h10C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TBL_CMD = 16'h110;
  localparam logic [APB_ADDR_W-1:0] ADDR_TBL_STATUS = 16'h114;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_STATUS = 16'h300;

  // Plain read/write registers
  typedef enum int unsigned {
    RW_CTRL,
    RW_LPN_CAPACITY,
    RW_MAP_BASE_LO,
    RW_MAP_BASE_HI,
    RW_FILL_TIMEOUT,
    RW_GC_WATERMARK,
    RW_HOST_WATERMARK,
    RW_GC_POLICY,
    RW_READ_DISTURB_LIMIT,
    RW_REFRESH_ERRORS,
    RW_TIMEOUT_READ,
    RW_TIMEOUT_PROG,
    RW_TIMEOUT_ERASE,
    RW_TIMEOUT_RESET,
    RW_RESUME_WINDOW,
    RW_SUSPEND_BUDGET,
    RW_AGE_LIMIT,
    RW_ONFI_TIMING0,
    RW_ONFI_TIMING1,
    RW_STAGE_MIN,
    RW_DECODE,
    RW_RECOVERY,
    RW_REBUILD_WAIT,
    RW_TBL_CTRL,
    RW_INT_ENABLE,
    RW_COUNT
  } rw_index_e;

  localparam logic [APB_ADDR_W-1:0] RW_ADDR[RW_COUNT] = '{
      16'h010,
      16'h040,
      16'h044,
      16'h048,
      16'h04C,
      16'h060,
      16'h064,
      16'h068,
      16'h06C,
      16'h070,
      16'h080,
      16'h084,
      16'h088,
      16'h08C,
      16'h090,
      16'h094,
      16'h098,
      16'h0A0,
      16'h0A4,
      16'h0C0,
      16'h0C4,
      16'h0C8,
      16'h0CC,
      16'h100,
      16'h304
  };

  localparam logic [31:0] RW_MASK[RW_COUNT] = '{
      32'h0000_0003,
      32'hFFFF_FFFF,
      32'hFFFF_FFF0,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'h0FFF_0FFF,
      32'h0FFF_0FFF,
      32'h0000_00FF,
      32'h00FF_FFFF,
      32'h0000_3FFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h00FF_FFFF,
      32'h0000_00FF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'h7F7F_7F7F,
      32'h071F_1F1F,
      32'h0000_1F0F,
      32'h00FF_FFFF,
      32'h0000_010F,
      32'h0000_077F
  };

  localparam logic [31:0] RW_RESET[RW_COUNT] = '{
      32'h0000_0002,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0009_27C0,
      32'h0006_0004,
      32'h0001_0002,
      32'h0000_0001,
      32'h000F_4240,
      32'h0000_0060,
      32'h0001_D4C0,
      32'h001B_7740,
      32'h00B7_1B00,
      32'h0009_27C0,
      32'h0000_EA60,
      32'h0000_0008,
      32'h0012_4F80,
      32'hB45A_303C,
      32'h004B_0C3C,
      32'h0818_1010,
      32'h0114_1410,
      32'h0000_100F,
      32'h0030_0000,
      32'h0000_0000,
      32'h0000_0000
  };

  // Register field layouts
  typedef struct packed {
    logic [29:0] unused;
    logic        suspend_enable;
    logic        intake_enable;
  } ctrl_t;

  typedef struct packed {
    logic [3:0]         unused_high;
    logic [BLOCK_W-1:0] high;
    logic [3:0]         unused_low;
    logic [BLOCK_W-1:0] low;
  } watermark_t;

  typedef struct packed {
    logic [7:0] t_ccs;
    logic [7:0] t_adl;
    logic [7:0] t_whr;
    logic [7:0] t_wb;
  } onfi0_t;

  typedef struct packed {
    logic [7:0] unused;
    logic [7:0] t_feat;
    logic [7:0] t_rr;
    logic [7:0] t_rhw;
  } onfi1_t;

  typedef struct packed {
    logic                unused_recov;
    logic [STG_SLOT_W:0] recov;
    logic                unused_gc;
    logic [STG_SLOT_W:0] gc;
    logic                unused_host_write;
    logic [STG_SLOT_W:0] host_write;
    logic                unused_host_read;
    logic [STG_SLOT_W:0] host_read;
  } stage_min_t;

  typedef struct packed {
    logic [4:0]  unused_high;
    logic [2:0]  ms_offset;
    logic [2:0]  unused_offset;
    logic [4:0]  ms_soft_max_iter;
    logic [2:0]  unused_soft;
    logic [4:0]  ms_hard_max_iter;
    logic [2:0]  unused_hard;
    logic [4:0]  bf_max_iter;
  } decode_t;

  typedef struct packed {
    logic [18:0] unused_high;
    logic [4:0]  sweep_offsets;
    logic [3:0]  unused_low;
    logic [3:0]  step_enable;
  } recovery_t;

  typedef struct packed {
    logic [22:0] unused_high;
    logic        auto_inc;
    logic [3:0]  unused_low;
    anf_table_e  table_id;
  } tbl_ctrl_t;

  // APB transfer state
  logic                           alive;
  logic                           access_done;
  logic                           capture;
  logic        [      WORD_W-1:0] word;
  logic        [            31:0] strobe_mask;
  logic        [            31:0] write_bits;
  logic                           write_fire;
  logic                           read_fire;
  logic        [            31:0] read_word;
  logic                           read_hit;
  logic                           command_error;
  logic                           tbl_cmd_write;
  logic        [            31:0] rdata_q;
  logic                           slverr_q;

  // Register state
  logic        [            31:0] rw_q             [        RW_COUNT];
  ctrl_t                          ctrl;
  watermark_t                     gc_watermark;
  watermark_t                     host_watermark;
  onfi0_t                         onfi0;
  onfi1_t                         onfi1;
  stage_min_t                     stage_min;
  decode_t                        decode;
  recovery_t                      recovery;
  tbl_ctrl_t                      tbl_ctrl;
  logic                           ready_q;
  logic                           clean_busy_q;
  anf_gc_status_t                 gc_status_q;
  logic                           fatal_q;
  logic        [            31:0] event_word;
  logic                           event_hit;
  logic                           map_clean_q;
  logic                           clean_request;
  logic                           clean_pending;
  logic                           clean_busy_next;
  logic        [     CYCLE_W-1:0] cycle;
  logic        [  CYCLE_HI_W-1:0] cycle_hi_q;
  logic        [  CYCLE_HI_W-1:0] cycle_hi_pending;

  // Table window state
  logic        [ TBL_INDEX_W-1:0] tbl_index_q;
  logic        [            63:0] tbl_data_q;
  logic                           tbl_busy;
  logic                           tbl_timeout;
  logic                           tbl_write_cmd;
  logic                           tbl_read_cmd;

  // Events, interrupts and log
  logic        [ EVENT_KINDS-1:0] event_bits;
  logic                           unused_bits;
  logic        [    INT_BITS-1:0] int_status;
  logic        [    INT_BITS-1:0] int_set;

  // Decode the transfer
  assign s_apb_pready = alive;
  assign s_apb_prdata = rdata_q;
  assign s_apb_pslverr = slverr_q;
  assign access_done = s_apb_psel && s_apb_penable && alive;
  assign capture = !access_done;
  assign word = s_apb_paddr[APB_ADDR_W-1:2];
  assign strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  assign write_bits = s_apb_pwdata & strobe_mask;
  assign write_fire = access_done && s_apb_pwrite && !slverr_q;
  assign read_fire = access_done && !s_apb_pwrite && !slverr_q;

  function automatic logic at(logic [WORD_W-1:0] current, logic [APB_ADDR_W-1:0] address);
    return {current, 2'b00} == address;
  endfunction

  // Reject table commands while busy or before ready
  assign tbl_write_cmd = write_bits[0];
  assign tbl_read_cmd = write_bits[1] && !write_bits[0];
  assign tbl_cmd_write = at(word, ADDR_TBL_CMD) && s_apb_pwrite;
  assign command_error = tbl_cmd_write && (tbl_write_cmd || tbl_read_cmd) && (tbl_busy || !ready_q);

  // Name register fields
  assign ctrl = ctrl_t'(rw_q[RW_CTRL]);
  assign gc_watermark = watermark_t'(rw_q[RW_GC_WATERMARK]);
  assign host_watermark = watermark_t'(rw_q[RW_HOST_WATERMARK]);
  assign onfi0 = onfi0_t'(rw_q[RW_ONFI_TIMING0]);
  assign onfi1 = onfi1_t'(rw_q[RW_ONFI_TIMING1]);
  assign stage_min = stage_min_t'(rw_q[RW_STAGE_MIN]);
  assign decode = decode_t'(rw_q[RW_DECODE]);
  assign recovery = recovery_t'(rw_q[RW_RECOVERY]);
  assign tbl_ctrl = tbl_ctrl_t'(rw_q[RW_TBL_CTRL]);

  // Gather fields that only the read path uses
  assign unused_bits = ^{
          s_apb_pprot,
          ctrl.unused,
          gc_watermark.unused_high,
          gc_watermark.unused_low,
          host_watermark.unused_high,
          host_watermark.unused_low,
          onfi1.unused,
          stage_min.unused_recov,
          stage_min.unused_gc,
          stage_min.unused_host_write,
          stage_min.unused_host_read,
          decode.unused_high,
          decode.unused_offset,
          decode.unused_soft,
          decode.unused_hard,
          recovery.unused_high,
          recovery.unused_low,
          tbl_ctrl.unused_high,
          tbl_ctrl.unused_low
      };

  // Select read data
  always_comb begin
    read_word = '0;
    read_hit  = 1'b0;

    for (int index = 0; index < RW_COUNT; index++) begin
      if (at(word, RW_ADDR[index])) begin
        read_word = rw_q[index];
        read_hit  = 1'b1;
      end
    end

    if (event_hit) begin
      read_word = event_word;
      read_hit  = 1'b1;
    end
    if (at(word, ADDR_ID)) begin
      read_word = BLOCK_ID;
      read_hit  = 1'b1;
    end
    if (at(word, ADDR_GEOMETRY0)) begin
      read_word = {
        16'(CFG.blocks), 4'(CFG.recov_contexts), 4'(CFG.planes), 4'(CFG.ces), 4'(CFG.channels)
      };
      read_hit = 1'b1;
    end
    if (at(word, ADDR_GEOMETRY1)) begin
      read_word = {16'(CFG.map_sets), 16'(CFG.wordlines)};
      read_hit  = 1'b1;
    end
    // Take the free count straight from its flop in the allocator, so a STATUS read set up two
    // cycles after a TBL_CMD write of SB_STATE already counts the write
    if (at(word, ADDR_STATUS)) begin
      read_word = {3'b0, free_count, 13'b0, fatal_q, clean_busy_q, ready_q};
      read_hit  = 1'b1;
    end
    if (at(word, ADDR_COMMAND) || at(word, ADDR_TBL_CMD)) begin
      read_hit = 1'b1;
    end
    if (at(word, ADDR_GC_STATUS)) begin
      read_word = {
        15'b0, gc_status_q.running, 1'b0, gc_status_q.state, 12'(gc_status_q.victim)
      };
      read_hit = 1'b1;
    end
    if (at(word, ADDR_GC_COUNT)) begin
      read_word = {gc_status_q.parked, gc_status_q.erased};
      read_hit  = 1'b1;
    end
    if (at(word, ADDR_CYCLE_LO)) begin
      read_word = cycle[31:0];
      read_hit  = 1'b1;
    end
    if (at(word, ADDR_CYCLE_HI)) begin
      read_word = 32'(cycle_hi_q);
      read_hit  = 1'b1;
    end
    if (at(word, ADDR_TBL_INDEX)) begin
      read_word = 32'(tbl_index_q);
      read_hit  = 1'b1;
    end
    if (at(word, ADDR_TBL_DATA_LO)) begin
      read_word = tbl_data_q[31:0];
      read_hit  = 1'b1;
    end
    if (at(word, ADDR_TBL_DATA_HI)) begin
      read_word = tbl_data_q[63:32];
      read_hit  = 1'b1;
    end
    if (at(word, ADDR_TBL_STATUS)) begin
      read_word = {30'b0, tbl_timeout, tbl_busy};
      read_hit  = 1'b1;
    end
    if (at(word, ADDR_INT_STATUS)) begin
      read_word = 32'(int_status);
      read_hit  = 1'b1;
    end
  end

  // Answer one cycle after the setup phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive            <= 1'b0;
      rdata_q          <= '0;
      slverr_q         <= 1'b0;
      cycle_hi_pending <= '0;
    end else begin
      alive <= 1'b1;
      if (capture) begin
        rdata_q          <= (s_apb_psel && !s_apb_pwrite && read_hit) ? read_word : '0;
        slverr_q         <= s_apb_psel && (!read_hit || command_error);
        cycle_hi_pending <= cycle[CYCLE_W-1:32];
      end
    end
  end

  // Write plain registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < RW_COUNT; index++) begin
        rw_q[index] <= RW_RESET[index];
      end
    end else if (write_fire) begin
      for (int index = 0; index < RW_COUNT; index++) begin
        if (at(word, RW_ADDR[index])) begin
          rw_q[index] <= ((rw_q[index] & ~strobe_mask) | write_bits) & RW_MASK[index];
        end
      end
    end
  end

  // Hold CLEAN_BUSY from the command until the map reports its walk, so a
  // STATUS read right after the command cannot miss it.
  assign clean_request = write_fire && at(
      word, ADDR_COMMAND
  ) && write_bits[0] && ready_q && !clean_busy_q;
  assign clean_busy_next = map_clean_busy || clean_request || clean_pending;

  // Track block status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q       <= 1'b0;
      clean_busy_q  <= 1'b0;
      gc_status_q   <= '0;
      map_clean_q   <= 1'b0;
      clean_pending <= 1'b0;
      cycle         <= '0;
      cycle_hi_q    <= '0;
    end else begin
      ready_q <= block_ready;
      clean_busy_q <= clean_busy_next;
      clean_pending <= clean_busy_next && !map_clean_busy;
      gc_status_q <= gc_status;
      map_clean_q <= clean_request;
      cycle <= cycle + 1'b1;
      if (read_fire && at(word, ADDR_CYCLE_LO)) begin
        cycle_hi_q <= cycle_hi_pending;
      end
    end
  end

  // Drive the policy
  always_comb begin
    policy                     = '0;
    policy.intake_enable       = ctrl.intake_enable;
    policy.lpn_capacity        = rw_q[RW_LPN_CAPACITY];
    policy.map_base            = {rw_q[RW_MAP_BASE_HI], rw_q[RW_MAP_BASE_LO]};
    policy.map_clean_start     = map_clean_q;
    policy.fill_timeout        = rw_q[RW_FILL_TIMEOUT][TIMER_W-1:0];
    policy.gc_start_free       = gc_watermark.low;
    policy.gc_stop_free        = gc_watermark.high;
    policy.host_stall_free     = host_watermark.low;
    policy.gc_reserved         = host_watermark.high;
    policy.timeout_read        = rw_q[RW_TIMEOUT_READ][TIMER_W-1:0];
    policy.timeout_prog        = rw_q[RW_TIMEOUT_PROG][TIMER_W-1:0];
    policy.timeout_erase       = rw_q[RW_TIMEOUT_ERASE][TIMER_W-1:0];
    policy.timeout_reset       = rw_q[RW_TIMEOUT_RESET][TIMER_W-1:0];
    policy.suspend_enable      = ctrl.suspend_enable;
    policy.resume_window       = rw_q[RW_RESUME_WINDOW][TIMER_W-1:0];
    policy.suspend_budget      = rw_q[RW_SUSPEND_BUDGET][7:0];
    policy.age_limit           = rw_q[RW_AGE_LIMIT][TIMER_W-1:0];
    policy.onfi.t_wb           = onfi0.t_wb;
    policy.onfi.t_whr          = onfi0.t_whr;
    policy.onfi.t_adl          = onfi0.t_adl;
    policy.onfi.t_ccs          = onfi0.t_ccs;
    policy.onfi.t_rhw          = onfi1.t_rhw;
    policy.onfi.t_rr           = onfi1.t_rr;
    policy.onfi.t_feat         = onfi1.t_feat;
    policy.stg_min_host_read   = stage_min.host_read;
    policy.stg_min_host_write  = stage_min.host_write;
    policy.stg_min_gc          = stage_min.gc;
    policy.stg_min_recov       = stage_min.recov;
    policy.bf_max_iter         = decode.bf_max_iter;
    policy.gc_wear_weight      = rw_q[RW_GC_POLICY][7:0];
    policy.read_disturb_limit  = rw_q[RW_READ_DISTURB_LIMIT][TIMER_W-1:0];
    policy.refresh_error_limit = rw_q[RW_REFRESH_ERRORS][ERRCNT_W-1:0];
    policy.ms_hard_max_iter    = decode.ms_hard_max_iter;
    policy.ms_soft_max_iter    = decode.ms_soft_max_iter;
    policy.recov_step_enable   = recovery.step_enable;
    policy.sweep_offsets       = recovery.sweep_offsets;
    policy.ms_offset           = decode.ms_offset;
    policy.rebuild_wait_limit  = rw_q[RW_REBUILD_WAIT][TIMER_W-1:0];
  end

  // Run the table window
  anf_regs_table #(
      .TBL_INDEX_W(TBL_INDEX_W)
  ) u_table (
      .clk(clk),
      .rst_n(rst_n),
      .write_command(write_fire && at(word, ADDR_TBL_CMD) && tbl_write_cmd),
      .read_command(write_fire && at(word, ADDR_TBL_CMD) && tbl_read_cmd),
      .index_write(write_fire && at(word, ADDR_TBL_INDEX)),
      .data_lo_write(write_fire && at(word, ADDR_TBL_DATA_LO)),
      .data_hi_write(write_fire && at(word, ADDR_TBL_DATA_HI)),
      .status_write(write_fire && at(word, ADDR_TBL_STATUS)),
      .write_bits(write_bits),
      .strobe_mask(strobe_mask),
      .table_id(tbl_ctrl.table_id),
      .auto_inc(tbl_ctrl.auto_inc),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr(tbl_wr),
      .tbl_rd_valid(tbl_rd_valid),
      .tbl_rd(tbl_rd),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp_data(tbl_rsp_data),
      .tbl_index_q(tbl_index_q),
      .tbl_data_q(tbl_data_q),
      .tbl_busy(tbl_busy),
      .tbl_timeout(tbl_timeout)
  );

  // Count and log events
  anf_regs_events #(
      .CYCLE_W(CYCLE_W)
  ) u_events (
      .clk(clk),
      .rst_n(rst_n),
      .word(word),
      .write_fire(write_fire),
      .pop_bit(write_bits[0]),
      .overflow_clear_bit(write_bits[8]),
      .cycle(cycle),
      .events(events),
      .level2_attempt(level2_attempt),
      .level2_success(level2_success),
      .sweep_attempt(sweep_attempt),
      .sweep_success(sweep_success),
      .soft_attempt(soft_attempt),
      .soft_success(soft_success),
      .rebuild_attempt(rebuild_attempt),
      .rebuild_success(rebuild_success),
      .event_bits(event_bits),
      .fatal_q(fatal_q),
      .event_word(event_word),
      .event_hit(event_hit)
  );

  // Raise interrupts
  always_comb begin
    int_set = '0;
    int_set[EVENT_KINDS-1:0] = event_bits;
    int_set[INT_CLEAN_DONE] = clean_busy_q && !clean_busy_next;
    int_set[INT_READY] = !ready_q && block_ready;
    int_set[INT_GROWN_FULL] = grown_full_event;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status <= '0;
      irq        <= 1'b0;
    end else begin
      if (write_fire && at(word, ADDR_INT_STATUS)) begin
        int_status <= (int_status & ~write_bits[INT_BITS-1:0]) | int_set;
      end else begin
        int_status <= int_status | int_set;
      end
      irq <= |(int_status & rw_q[RW_INT_ENABLE][INT_BITS-1:0]);
    end
  end

`ifndef SYNTHESIS
  apb_hold_transfer :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel && $stable(
      s_apb_paddr
  ));
`endif

endmodule
