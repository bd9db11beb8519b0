// Per-bank row-hit summary

module qz_bank_hits
  import qz_pkg::*;
#(
    parameter int ENTRIES = 64
) (
    input  logic      [     ENTRIES-1:0] i_hit,
    input  bank_idx_t [     ENTRIES-1:0] i_bank,
    output logic      [NUM_BANK_IDX-1:0] o_any,
    output logic      [NUM_BANK_IDX-1:0] o_multi
);

  localparam int GROUP = 8;
  localparam int GROUPS = (ENTRIES + GROUP - 1) / GROUP;

  logic [NUM_BANK_IDX-1:0][ENTRIES-1:0] bank_hit;
  logic [NUM_BANK_IDX-1:0][ GROUPS-1:0] group_any;
  logic [NUM_BANK_IDX-1:0][ GROUPS-1:0] group_multi;

  // Sort hitting entries by bank
  always_comb begin
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        bank_hit[b][e] = i_hit[e] && i_bank[e] == bank_idx_t'(b);
      end
    end
  end

  // Count to two in groups of eight, then across groups
  always_comb begin
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_any[b][g]   = 1'b0;
        group_multi[b][g] = 1'b0;
        for (int k = g * GROUP; k < (g + 1) * GROUP && k < ENTRIES; k++) begin
          group_multi[b][g] = group_multi[b][g] || (group_any[b][g] && bank_hit[b][k]);
          group_any[b][g]   = group_any[b][g] || bank_hit[b][k];
        end
      end
      o_any[b]   = 1'b0;
      o_multi[b] = 1'b0;
      for (int g = 0; g < GROUPS; g++) begin
        o_multi[b] = o_multi[b] || group_multi[b][g] || (o_any[b] && group_any[b][g]);
        o_any[b]   = o_any[b] || group_any[b][g];
      end
    end
  end

`ifndef SYNTHESIS
  // The flags agree with a plain count once the hits are known; the module
  // has no clock or reset of its own
  always_comb begin
    for (int b = 0; b < NUM_BANK_IDX; b++) begin
      if (!$isunknown(bank_hit[b])) begin
        a_any_count :
        assert final (o_any[b] == (bank_hit[b] != '0))
        else $error("bank %0d hit flag differs from its hits", b);

        a_multi_count :
        assert final (o_multi[b] == ($countones(bank_hit[b]) > 1))
        else $error("bank %0d second-hit flag differs from its hits", b);
      end
    end
  end
`endif

endmodule
