// Compact merge stage

module tct_compact_merge
  import tct_pkg::*;
#(
    parameter int LISTS   = 16,
    parameter int SLOTS   = 1,
    parameter int ENTRY_W = 8,
    parameter int COUNT_W = 10
) (
    input  logic                                              i_clk,
    input  logic [       LISTS-1:0][COUNT_W-1:0]              i_count,
    input  logic [       LISTS-1:0][  SLOTS-1:0][ENTRY_W-1:0] i_entry,
    output logic [     COUNT_W-1:0]                           o_count,
    output logic [MAX_CLUSTERS-1:0][ENTRY_W-1:0]              o_entry
);

  localparam int LEVELS = $clog2(LISTS);

  logic [LEVELS:0][LISTS-1:0][COUNT_W-1:0] scan;
  logic [LISTS-1:0][COUNT_W-1:0] start;
  logic [MAX_CLUSTERS-1:0][ENTRY_W-1:0] entry_nxt;

  if (SLOTS > MAX_CLUSTERS) begin : g_slot_check
    $error("tct_compact_merge: SLOTS %0d is above MAX_CLUSTERS", SLOTS);
  end

  // Count the entries ahead of each list in log depth
  assign scan[0] = i_count;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar list = 0; list < LISTS; list++) begin : g_list
      if (list >= (1 << level)) begin : g_add
        assign scan[level+1][list] = scan[level][list] + scan[level][list-(1<<level)];
      end else begin : g_keep
        assign scan[level+1][list] = scan[level][list];
      end
    end
  end

  // Start each list after the entries of the lists before it
  for (genvar list = 0; list < LISTS; list++) begin : g_start
    if (list == 0) begin : g_first
      assign start[list] = '0;
    end else begin : g_later
      assign start[list] = scan[LEVELS][list-1];
    end
  end

  // Route entry m of list i to output start[i] + m
  always_comb begin
    entry_nxt = '0;
    for (int out = 0; out < MAX_CLUSTERS; out++) begin
      for (int list = 0; list < LISTS; list++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (slot <= out) begin
            if (start[list] == COUNT_W'(out - slot) && i_count[list] > COUNT_W'(slot)) begin
              entry_nxt[out] |= i_entry[list][slot];
            end
          end
        end
      end
    end
  end

  // Register the merged list
  always_ff @(posedge i_clk) begin
    o_count <= scan[LEVELS][LISTS-1];
    o_entry <= entry_nxt;
  end

endmodule
