// Syndrome fold of one column group

module anf_bf_fold
  import anf_ldpc_pkg::*;
(
    input  logic [                3:0]             group,
    input  logic [LDPC_GROUP_BITS-1:0]             bits,
    output logic [      LDPC_ROWS-1:0][LDPC_Z-1:0] syndrome
);

  localparam int unsigned GROUPS = LDPC_GROUPS;
  localparam int unsigned COLUMNS = LDPC_GROUP_COLUMNS;
  localparam int unsigned ROWS = LDPC_ROWS;
  localparam int unsigned Z = LDPC_Z;

  logic [GROUPS-1:0] select;

  // Decode the group once for every circulant
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      select[g] = group == 4'(g);
    end
  end

  // Each circulant position selects among its nine fixed rotations
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic [COLUMNS-1:0][Z-1:0] rotated;

    for (genvar k = 0; k < COLUMNS; k++) begin : g_column
      logic [GROUPS-1:0][Z-1:0] terms;

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        localparam logic [7:0] SHIFT = LDPC_CIRCULANT[r][g*COLUMNS+k];

        if (SHIFT != 8'hff) begin : g_present
          // Each rotation reads its own window of the doubled column
          /* verilator lint_off UNUSEDSIGNAL */
          logic [2*Z-1:0] doubled;
          /* verilator lint_on UNUSEDSIGNAL */
          assign doubled  = {bits[k*Z+:Z], bits[k*Z+:Z]};
          assign terms[g] = select[g] ? doubled[int'(SHIFT)+:Z] : '0;
        end else begin : g_absent
          assign terms[g] = '0;
        end
      end

      always_comb begin
        rotated[k] = '0;
        for (int g = 0; g < GROUPS; g++) begin
          rotated[k] = rotated[k] | terms[g];
        end
      end
    end

    always_comb begin
      syndrome[r] = '0;
      for (int k = 0; k < COLUMNS; k++) begin
        syndrome[r] = syndrome[r] ^ rotated[k];
      end
    end
  end

endmodule
