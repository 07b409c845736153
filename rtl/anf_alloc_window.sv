// Superblock table window decode

module anf_alloc_window
  import anf_pkg::*;
  import anf_alloc_pkg::*;
#(
    parameter int unsigned BLOCKS = 16
) (
    input  logic        init_done,
    input  logic        tbl_wr_valid,
    // Only the table and index of a write are decoded here
    /* verilator lint_off UNUSEDSIGNAL */
    input  anf_tbl_wr_t tbl_wr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        tbl_rd_valid,
    input  anf_tbl_rd_t tbl_rd,
    output logic        table_access,
    output logic        wr_bad,
    output logic        wr_pending,
    output logic        wr_state,
    output logic        wr_grown,
    output logic        rd_ok,
    output logic        rd_in_range,
    output logic        rd_bad,
    output logic        rd_pending,
    output logic        rd_state
);

  localparam int unsigned PENDING_BIT = 12;

  logic wr_ok;

  function automatic logic is_mine(anf_table_e table_id);
    return table_id == TBL_BAD_DIE || table_id == TBL_SB_STATE || table_id == TBL_GROWN;
  endfunction

  function automatic logic in_range(anf_table_e table_id, logic [15:0] index);
    case (table_id)
      TBL_BAD_DIE: return 32'(index[PENDING_BIT-1:0]) < BLOCKS && index[15:PENDING_BIT+1] == '0;
      TBL_SB_STATE: return 32'(index) < BLOCKS;
      default: return 32'(index) < GROWN_ENTRIES;
    endcase
  endfunction

  // Decode writes
  assign wr_ok = tbl_wr_valid && init_done && is_mine(
      tbl_wr.table_id
  ) && in_range(
      tbl_wr.table_id, tbl_wr.index
  );
  assign wr_bad = wr_ok && tbl_wr.table_id == TBL_BAD_DIE && !tbl_wr.index[PENDING_BIT];
  assign wr_pending = wr_ok && tbl_wr.table_id == TBL_BAD_DIE && tbl_wr.index[PENDING_BIT];
  assign wr_state = wr_ok && tbl_wr.table_id == TBL_SB_STATE;
  assign wr_grown = wr_ok && tbl_wr.table_id == TBL_GROWN;

  // Decode reads
  assign rd_ok = tbl_rd_valid && init_done && is_mine(tbl_rd.table_id);
  assign rd_in_range = in_range(tbl_rd.table_id, tbl_rd.index);
  assign rd_bad = rd_ok && rd_in_range && tbl_rd.table_id == TBL_BAD_DIE
      && !tbl_rd.index[PENDING_BIT];
  assign rd_pending = rd_ok && rd_in_range && tbl_rd.table_id == TBL_BAD_DIE
      && tbl_rd.index[PENDING_BIT];
  assign rd_state = rd_ok && rd_in_range && tbl_rd.table_id == TBL_SB_STATE;

  // Hold the internal table users in any cycle of a window access, and until the walk ends
  assign table_access = tbl_wr_valid || tbl_rd_valid || !init_done;

endmodule
