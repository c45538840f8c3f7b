// ============================================================================
// aks_cov_acl_resolve.sv
// Test-plan cover points of the priority resolver
// ============================================================================

module aks_cov_acl_resolve
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = 512,
    parameter int unsigned BANK_COUNT  = 4
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input slot_t                                     m_slot_i,
    input logic    [ENTRY_COUNT-1:0]                 m_hit_i,
    input logic    [ENTRY_COUNT-1:0][PRIORITY_W-1:0] entry_priority_i,
    input slot_t                                     t_slot_i,
    input winner_t                                   t_winner_i
);

  localparam int unsigned BANK_SIZE = ENTRY_COUNT / BANK_COUNT;

  // --------------------------------------------------------------------------
  // Ties at T1
  // --------------------------------------------------------------------------
  // The best priority of each bank and how many of its hits hold it, then
  // the best over the banks and how many banks reach it
  logic        [BANK_COUNT-1:0]                 bank_hit;
  logic        [BANK_COUNT-1:0][PRIORITY_W-1:0] bank_best;
  logic        [BANK_COUNT-1:0]                 bank_tie;
  logic                                         any_hit;
  logic        [PRIORITY_W-1:0]                 best;
  int unsigned                                  best_banks;
  logic                                         winner_bank_tie;

  always_comb begin
    bank_hit  = '0;
    bank_best = '1;
    bank_tie  = '0;
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      int unsigned ties;
      ties = 0;
      for (int entry = bank * BANK_SIZE; entry < (bank + 1) * BANK_SIZE; entry++) begin
        if (m_hit_i[entry]) begin
          if (!bank_hit[bank] || entry_priority_i[entry] < bank_best[bank]) begin
            bank_best[bank] = entry_priority_i[entry];
            ties = 1;
          end else if (entry_priority_i[entry] == bank_best[bank]) begin
            ties++;
          end
          bank_hit[bank] = 1'b1;
        end
      end
      bank_tie[bank] = ties > 1;
    end

    any_hit = 1'b0;
    best = '1;
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      if (bank_hit[bank] && (!any_hit || bank_best[bank] < best)) best = bank_best[bank];
      any_hit |= bank_hit[bank];
    end

    best_banks = 0;
    winner_bank_tie = 1'b0;
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      if (bank_hit[bank] && bank_best[bank] == best) begin
        best_banks++;
        winner_bank_tie |= bank_tie[bank];
      end
    end
  end

  logic lookup;
  assign lookup = m_slot_i.valid && !m_slot_i.bubble && any_hit;

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // Winning priority held by two entries of one bank, and by two banks
  tie_in_bank_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup && winner_bank_tie);
  tie_across_banks_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lookup && best_banks > 1);

  // Winner in each bank of the shipped build
  logic [BANK_COUNT-1:0] winner_bank;

  always_comb begin
    winner_bank = '0;
    for (int bank = 0; bank < BANK_COUNT; bank++) begin
      winner_bank[bank] = t_slot_i.valid && !t_slot_i.bubble && t_winner_i.hit &&
          32'(t_winner_i.index >> $clog2(BANK_SIZE)) == bank;
    end
  end

  if (BANK_COUNT == 4) begin : g_four_banks
    winner_bank0_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) winner_bank[0]);
    winner_bank1_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) winner_bank[1]);
    winner_bank2_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) winner_bank[2]);
    winner_bank3_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni) winner_bank[3]);
  end

endmodule
