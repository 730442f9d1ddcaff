// Cluster compaction

module tct_compact
  import tct_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  frame_t                        i_frame,
    input  logic                          i_top,
    input  logic       [  HALF_XTALS-1:0] i_seed,
    input  seed_data_t [  HALF_XTALS-1:0] i_data,
    input  logic                          i_err,
    input  logic                          i_mon_snapshot,
    input  logic                          i_mon_clear,
    input  logic       [  APB_ADDR_W-1:0] i_mon_addr,
    output logic                          o_valid,
    output frame_t                        o_frame,
    output logic                          o_top,
    output logic       [MAX_CLUSTERS-1:0] o_cluster_valid,
    output cluster_t   [MAX_CLUSTERS-1:0] o_cluster,
    output logic                          o_overflow,
    output logic       [   COUNTER_W-1:0] o_mon_rdata,
    output logic                          o_overflow_event
);

  typedef struct packed {
    seed_data_t       data;
    logic [COL_W-1:0] col;
    logic [ROW_W-1:0] row;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);
  localparam int COUNT_W = HALF_XTAL_W + 1;
  localparam int GROUP = 16;
  localparam int GROUPS = (HALF_XTALS + GROUP - 1) / GROUP;
  localparam int FAN = 8;
  localparam int BLOCKS = (GROUPS + FAN - 1) / FAN;
  localparam int STAGES = 4;

  localparam logic [APB_ADDR_W-1:0] ADDR_BOTTOM = MON_COMPACT_BASE;
  localparam logic [APB_ADDR_W-1:0] ADDR_TOP = MON_COMPACT_BASE + APB_ADDR_W'(4);
  localparam logic [APB_ADDR_W-1:0] ADDR_FRAMES = MON_COMPACT_BASE + APB_ADDR_W'(8);

  logic [GROUPS*GROUP-1:0][COUNT_W-1:0] position_count;
  logic [GROUPS*GROUP-1:0][ENTRY_W-1:0] position_entry;
  logic [GROUPS-1:0][COUNT_W-1:0] group_count;
  logic [GROUPS-1:0][MAX_CLUSTERS-1:0][ENTRY_W-1:0] group_entry;
  logic [BLOCKS*FAN-1:0][COUNT_W-1:0] group_count_padded;
  logic [BLOCKS*FAN-1:0][MAX_CLUSTERS-1:0][ENTRY_W-1:0] group_entry_padded;
  logic [BLOCKS-1:0][COUNT_W-1:0] block_count;
  logic [BLOCKS-1:0][MAX_CLUSTERS-1:0][ENTRY_W-1:0] block_entry;
  logic [COUNT_W-1:0] half_count;
  logic [MAX_CLUSTERS-1:0][ENTRY_W-1:0] half_entry;
  entry_t [MAX_CLUSTERS-1:0] out_entry;

  logic [STAGES-1:0] side_valid_r;
  logic [STAGES-1:0] side_top_r;
  frame_t [STAGES-1:0] side_frame_r;
  logic [STAGES-1:0] side_err_r;

  logic overflow;
  logic [COUNTER_W-1:0] excess;
  logic [COUNTER_W-1:0] bottom_events;
  logic [COUNTER_W-1:0] top_events;
  logic [COUNTER_W-1:0] frame_events;
  logic [COUNTER_W-1:0] bottom_count_r;
  logic [COUNTER_W-1:0] top_count_r;
  logic [COUNTER_W-1:0] frame_count_r;
  logic [COUNTER_W-1:0] bottom_snap_r;
  logic [COUNTER_W-1:0] top_snap_r;
  logic [COUNTER_W-1:0] frame_snap_r;
  logic [COUNTER_W-1:0] mon_rdata_nxt;
  cluster_t [MAX_CLUSTERS-1:0] cluster_nxt;
  logic [MAX_CLUSTERS-1:0] cluster_valid_nxt;

  // Tag every position with its place in the half
  for (genvar pos = 0; pos < GROUPS * GROUP; pos++) begin : g_position
    if (pos < HALF_XTALS) begin : g_real
      assign position_count[pos] = COUNT_W'(i_seed[pos]);
      assign position_entry[pos] = {i_data[pos], COL_W'(pos / HALF_ROWS), ROW_W'(pos % HALF_ROWS)};
    end else begin : g_pad
      assign position_count[pos] = '0;
      assign position_entry[pos] = '0;
    end
  end

  // Take the first four seeds of each group
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    tct_compact_merge #(
        .LISTS  (GROUP),
        .SLOTS  (1),
        .ENTRY_W(ENTRY_W),
        .COUNT_W(COUNT_W)
    ) u_merge (
        .i_clk  (i_clk),
        .i_count(position_count[group*GROUP+:GROUP]),
        .i_entry(position_entry[group*GROUP+:GROUP]),
        .o_count(group_count[group]),
        .o_entry(group_entry[group])
    );
  end

  // Take the first four seeds of each block of groups
  for (genvar group = 0; group < BLOCKS * FAN; group++) begin : g_pad_group
    if (group < GROUPS) begin : g_real
      assign group_count_padded[group] = group_count[group];
      assign group_entry_padded[group] = group_entry[group];
    end else begin : g_pad
      assign group_count_padded[group] = '0;
      assign group_entry_padded[group] = '0;
    end
  end

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    tct_compact_merge #(
        .LISTS  (FAN),
        .SLOTS  (MAX_CLUSTERS),
        .ENTRY_W(ENTRY_W),
        .COUNT_W(COUNT_W)
    ) u_merge (
        .i_clk  (i_clk),
        .i_count(group_count_padded[block*FAN+:FAN]),
        .i_entry(group_entry_padded[block*FAN+:FAN]),
        .o_count(block_count[block]),
        .o_entry(block_entry[block])
    );
  end

  // Take the first four seeds of the half
  tct_compact_merge #(
      .LISTS  (BLOCKS),
      .SLOTS  (MAX_CLUSTERS),
      .ENTRY_W(ENTRY_W),
      .COUNT_W(COUNT_W)
  ) u_merge_half (
      .i_clk  (i_clk),
      .i_count(block_count),
      .i_entry(block_entry),
      .o_count(half_count),
      .o_entry(half_entry)
  );

  // Carry frame details beside the datapath
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_valid_r <= '0;
      side_top_r   <= '0;
      side_frame_r <= '0;
      side_err_r   <= '0;
    end else begin
      side_valid_r <= {side_valid_r[STAGES-2:0], i_valid};
      side_top_r   <= {side_top_r[STAGES-2:0], i_top};
      side_frame_r <= {side_frame_r[STAGES-2:0], i_frame};
      side_err_r   <= {side_err_r[STAGES-2:0], i_err};
    end
  end

  // Build clusters
  assign overflow  = half_count > COUNT_W'(MAX_CLUSTERS);

  assign out_entry = half_entry;

  always_comb begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      cluster_valid_nxt[slot] = side_valid_r[STAGES-2] && (half_count > COUNT_W'(slot));
      cluster_nxt[slot].frame = side_frame_r[STAGES-2];
      cluster_nxt[slot].top = side_top_r[STAGES-2];
      cluster_nxt[slot].col = out_entry[slot].col;
      cluster_nxt[slot].row = side_top_r[STAGES-2] ? out_entry[slot].row + ROW_W'(HALF_ROWS)
          : out_entry[slot].row;
      cluster_nxt[slot].energy = out_entry[slot].data.energy;
      cluster_nxt[slot].nhits = out_entry[slot].data.nhits;
      cluster_nxt[slot].colsum = out_entry[slot].data.colsum;
      cluster_nxt[slot].rowsum = out_entry[slot].data.rowsum;
      cluster_nxt[slot].align_err = side_err_r[STAGES-2];
      cluster_nxt[slot].overflow = overflow;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cluster_valid  <= '0;
      o_overflow       <= 1'b0;
      o_overflow_event <= 1'b0;
    end else begin
      o_cluster_valid  <= cluster_valid_nxt;
      o_overflow       <= side_valid_r[STAGES-2] && overflow;
      o_overflow_event <= side_valid_r[STAGES-2] && overflow;
    end
  end

  always_ff @(posedge i_clk) begin
    o_cluster <= cluster_nxt;
  end

  assign o_valid = side_valid_r[STAGES-1];
  assign o_top = side_top_r[STAGES-1];
  assign o_frame = side_frame_r[STAGES-1];

  // Count seeds beyond four
  assign excess = COUNTER_W'(half_count) - COUNTER_W'(MAX_CLUSTERS);
  assign bottom_events = (side_valid_r[STAGES-2] && !side_top_r[STAGES-2] && overflow) ? excess : '0;
  assign top_events = (side_valid_r[STAGES-2] && side_top_r[STAGES-2] && overflow) ? excess : '0;
  assign frame_events = COUNTER_W'(side_valid_r[STAGES-2] && overflow);

  // Clear before this cycle's events and snapshot before both
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bottom_count_r <= '0;
      top_count_r <= '0;
      frame_count_r <= '0;
      bottom_snap_r <= '0;
      top_snap_r <= '0;
      frame_snap_r <= '0;
    end else begin
      bottom_count_r <= (i_mon_clear ? '0 : bottom_count_r) + bottom_events;
      top_count_r <= (i_mon_clear ? '0 : top_count_r) + top_events;
      frame_count_r <= (i_mon_clear ? '0 : frame_count_r) + frame_events;
      if (i_mon_snapshot) begin
        bottom_snap_r <= bottom_count_r;
        top_snap_r <= top_count_r;
        frame_snap_r <= frame_count_r;
      end
    end
  end

  // Read the snapshot
  always_comb begin
    unique case (i_mon_addr)
      ADDR_BOTTOM: mon_rdata_nxt = bottom_snap_r;
      ADDR_TOP: mon_rdata_nxt = top_snap_r;
      ADDR_FRAMES: mon_rdata_nxt = frame_snap_r;
      default: mon_rdata_nxt = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mon_rdata <= '0;
    end else begin
      o_mon_rdata <= mon_rdata_nxt;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  logic [STAGES:0][HALF_XTALS-1:0] seed_delay;
  logic [STAGES:0][HALF_XTAL_W:0] seed_total_delay;
  logic [MAX_CLUSTERS-1:0][HALF_XTAL_W-1:0] cluster_position;
  logic [MAX_CLUSTERS-1:0] position_order_ok;
  logic [MAX_CLUSTERS-1:0] position_seeded;
  logic [HALF_XTAL_W:0] expected_clusters;
  logic seed_overflow;

  // Delay the input seeds to the output
  assign seed_delay[0] = i_seed;
  assign seed_total_delay[0] = ($bits(seed_total_delay[0]))'($countones(i_seed));

  always_ff @(posedge i_clk) begin
    seed_delay[STAGES:1] <= seed_delay[STAGES-1:0];
    seed_total_delay[STAGES:1] <= seed_total_delay[STAGES-1:0];
  end

  assign seed_overflow = seed_total_delay[STAGES] > (HALF_XTAL_W + 1)'(MAX_CLUSTERS);
  assign expected_clusters = seed_overflow ? (HALF_XTAL_W + 1)'(MAX_CLUSTERS)
      : seed_total_delay[STAGES];

  for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_position_check
    assign cluster_position[slot] = HALF_XTAL_W'(o_cluster[slot].col * HALF_ROWS)
        + HALF_XTAL_W'(o_cluster[slot].row) - (o_cluster[slot].top ? HALF_XTAL_W'(HALF_ROWS) : '0);
    assign position_seeded[slot] = !o_cluster_valid[slot] || seed_delay[STAGES][cluster_position[slot]];
    if (slot == 0) begin : g_first
      assign position_order_ok[slot] = 1'b1;
    end else begin : g_later
      assign position_order_ok[slot] = !o_cluster_valid[slot]
          || (cluster_position[slot] > cluster_position[slot-1]);
    end
  end

  // Clusters are packed, ascending and come from seeds
  for (genvar slot = 1; slot < MAX_CLUSTERS; slot++) begin : g_packed
    a_packed :
    assert property (o_cluster_valid[slot] |-> o_cluster_valid[slot-1]);
  end

  a_ascending :
  assert property (o_valid |-> &position_order_ok);

  a_from_seed :
  assert property (o_valid |-> &position_seeded);

  // Cluster count and overflow flag follow the number of seeds
  a_cluster_count :
  assert property (o_valid |-> $countones(o_cluster_valid) == expected_clusters);

  a_overflow_flag :
  assert property (o_valid |-> o_overflow == seed_overflow);

  a_overflow_event :
  assert property (o_overflow_event == (o_valid && o_overflow));

  a_valid_only :
  assert property (!o_valid |-> o_cluster_valid == '0 && !o_overflow);

  a_latency :
  assert property (i_valid |-> ##STAGES o_valid);

  a_latency_idle :
  assert property (!i_valid |-> ##STAGES !o_valid);
`endif

endmodule
