// Hodoscope hits and cluster flags

module tct_hodo
  import tct_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_rel_valid,
    input  frame_t                         i_rel_frame,
    input  energy_t     [   NUM_TILES-1:0] i_rel_tile,
    input  logic                           i_valid,
    input  frame_t                         i_frame,
    input  logic                           i_top,
    input  logic        [MAX_CLUSTERS-1:0] i_cluster_valid,
    input  cluster_t    [MAX_CLUSTERS-1:0] i_cluster,
    // Every unit takes the whole configuration and reads only its own fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                           i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_commit_pending,
    input  frame_t                         i_commit_frame,
    input  logic                           i_tbl_we,
    input  logic        [ TBL_INDEX_W-1:0] i_tbl_addr,
    // Table entries hold fewer bits than a word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [  APB_DATA_W-1:0] i_tbl_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ TBL_INDEX_W-1:0] i_tbl_raddr,
    output logic        [  APB_DATA_W-1:0] o_tbl_rdata,
    output logic                           o_valid,
    output frame_t                         o_frame,
    output logic                           o_top,
    output logic        [MAX_CLUSTERS-1:0] o_cluster_valid,
    output cluster_t    [MAX_CLUSTERS-1:0] o_cluster,
    output hodo_flags_t [MAX_CLUSTERS-1:0] o_flags,
    output logic        [ HODO_LAYERS-1:0] o_layer
);

  localparam int HALVES = 2;
  localparam int GROUPS = HALVES * HODO_LAYERS;
  localparam int HIT_HISTORY = 1 << PERSIST_W;
  localparam int MATCH_ENTRIES = HALVES * TILES;
  localparam int RANGE_ENTRIES = NUM_TILES;
  localparam int XMIN_LSB = 0;
  localparam int XMAX_LSB = 8;

  // A lowered ALIGN_DELAY can release up to 81 frames ahead between the release that evaluates a
  // frame and the lookup of its clusters. The ring keeps 128 frames so that the entry of every
  // evaluated frame is still in place when its clusters arrive.
  localparam int RING_FRAMES = 128;
  localparam int RING_W = $clog2(RING_FRAMES);

  // Read the ring a fixed time after each release, for the frame that the release evaluates, so
  // that the data returns as the top-half clusters of that frame reach stage 1
  localparam int LOOKUP_DELAY = CLUSTER_DELAY + 1 - RAM_READ_LATENCY;

  localparam cfg_hodo_t HODO_RESET = '{hit_threshold: '0, tile_threshold: '0, persist: '0};

  typedef logic [TILES-1:0] layer_t;
  typedef logic signed [COL_W-1:0] xpos_t;

  typedef struct packed {
    logic signed [COL_W-1:0] xmax;
    logic signed [COL_W-1:0] xmin;
  } range_t;

  // Release side
  logic                                           rel_switched_r;
  logic                                           rel_switch;
  cfg_hodo_t                                      rel_active_r;
  cfg_hodo_t                                      rel_cfg;
  energy_t     [    NUM_TILES-1:0]                tile_value;

  logic                                           r0_valid_r;
  frame_t                                         r0_frame_r;
  energy_t     [    NUM_TILES-1:0]                r0_tile_r;
  cfg_hodo_t                                      r0_cfg_r;

  logic                                           r1_valid_r;
  frame_t                                         r1_frame_r;
  energy_t     [    NUM_TILES-1:0]                r1_value_r;
  logic        [   TILE_SUM_W-1:0]                r1_tile_threshold_r;
  logic        [    PERSIST_W-1:0]                r1_persist_r;
  logic        [    NUM_TILES-1:0]                tile_hit;

  logic                                           r2_valid_r;
  frame_t                                         r2_frame_r;
  logic        [    NUM_TILES-1:0]                r2_hit_r;
  logic        [  HIT_HISTORY-1:1]                r2_recent_r;
  logic        [    NUM_TILES-1:0]                persistent;

  logic        [  HIT_HISTORY-1:0]                hist_valid_r;
  frame_t      [  HIT_HISTORY-1:0]                hist_frame_r;
  logic        [  HIT_HISTORY-1:0][NUM_TILES-1:0] hist_hit_r;

  // Persistent hits per frame
  logic        [ LOOKUP_DELAY-1:0]                lookup_valid_r;
  logic        [ LOOKUP_DELAY-1:0][   RING_W-1:0] lookup_slot_r;
  logic                                           ring_read;
  logic        [       RING_W-1:0]                ring_raddr;
  logic        [    NUM_TILES-1:0]                ring_tiles;

  // Tables
  layer_t      [MATCH_ENTRIES-1:0]                match_shadow_r;
  layer_t      [MATCH_ENTRIES-1:0]                match_active_r;
  range_t      [RANGE_ENTRIES-1:0]                range_shadow_r;
  range_t      [RANGE_ENTRIES-1:0]                range_active_r;
  logic        [  TBL_INDEX_W-1:0]                match_index;
  logic        [  TBL_INDEX_W-1:0]                range_index;
  logic        [  TBL_INDEX_W-1:0]                match_rindex;
  logic        [  TBL_INDEX_W-1:0]                range_rindex;
  logic        [   APB_DATA_W-1:0]                tbl_rdata_nxt;

  // Cluster side
  logic                                           tbl_switched_r;
  logic                                           tbl_switch;

  logic                                           c1_valid_r;
  frame_t                                         c1_frame_r;
  logic                                           c1_top_r;
  logic        [ MAX_CLUSTERS-1:0]                c1_cluster_valid_r;
  cluster_t    [ MAX_CLUSTERS-1:0]                c1_cluster_r;
  xpos_t       [ MAX_CLUSTERS-1:0]                c1_x_r;
  layer_t                                         layer1;
  layer_t                                         layer2;
  layer_t      [        TILES-1:0]                match_row;
  range_t      [        TILES-1:0]                range1;
  range_t      [        TILES-1:0]                range2;

  logic                                           c2_valid_r;
  frame_t                                         c2_frame_r;
  logic                                           c2_top_r;
  logic        [ MAX_CLUSTERS-1:0]                c2_cluster_valid_r;
  cluster_t    [ MAX_CLUSTERS-1:0]                c2_cluster_r;
  logic        [  HODO_LAYERS-1:0]                c2_layer_r;
  layer_t      [        TILES-1:0]                c2_pair_r;
  layer_t      [ MAX_CLUSTERS-1:0]                c2_in1_r;
  layer_t      [ MAX_CLUSTERS-1:0]                c2_in2_r;
  hodo_flags_t [ MAX_CLUSTERS-1:0]                flags;

  // Switch thresholds and persistence at the release of the first frame at or after C
  assign rel_switch = i_rel_valid && i_commit_pending && !rel_switched_r && frame_reached(
      i_rel_frame, i_commit_frame
  );
  assign rel_cfg = rel_switch ? i_cfg.hodo : rel_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_switched_r <= 1'b0;
      rel_active_r   <= HODO_RESET;
    end else begin
      if (!i_commit_pending) begin
        rel_switched_r <= 1'b0;
      end else begin
        rel_switched_r <= rel_switched_r || rel_switch;
      end
      if (rel_switch) begin
        rel_active_r <= i_cfg.hodo;
      end
    end
  end

  // Stage 0, register the release with its configuration
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r0_valid_r <= 1'b0;
    end else begin
      r0_valid_r <= i_rel_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    r0_frame_r <= i_rel_frame;
    r0_tile_r  <= i_rel_tile;
    r0_cfg_r   <= rel_cfg;
  end

  // Stage 1, keep the tile values that pass the hit threshold
  always_comb begin
    for (int tile = 0; tile < NUM_TILES; tile++) begin
      tile_value[tile] = '0;
      if ((r0_tile_r[tile] != '0) && (r0_tile_r[tile] >= r0_cfg_r.hit_threshold)) begin
        tile_value[tile] = r0_tile_r[tile];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= r0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_frame_r          <= r0_frame_r;
    r1_value_r          <= tile_value;
    r1_tile_threshold_r <= r0_cfg_r.tile_threshold;
    r1_persist_r        <= r0_cfg_r.persist;
  end

  // Stage 2, compare each tile and its sums with both neighbours against the tile threshold
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      localparam int INDEX = group * TILES + tile;
      logic [TILE_SUM_W-1:0] own;
      logic [TILE_SUM_W-1:0] left;
      logic [TILE_SUM_W-1:0] right;

      assign own = TILE_SUM_W'(r1_value_r[INDEX]);

      if (tile > 0) begin : g_left
        assign left = own + TILE_SUM_W'(r1_value_r[INDEX-1]);
      end else begin : g_left_end
        assign left = own;
      end

      if (tile < TILES - 1) begin : g_right
        assign right = own + TILE_SUM_W'(r1_value_r[INDEX+1]);
      end else begin : g_right_end
        assign right = own;
      end

      // A sum with a neighbour is never below the tile alone, so the sums cover that case too
      assign tile_hit[INDEX] = (own != '0)
          && ((left >= r1_tile_threshold_r) || (right >= r1_tile_threshold_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r2_valid_r <= 1'b0;
    end else begin
      r2_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r2_frame_r <= r1_frame_r;
    r2_hit_r   <= tile_hit;
  end

  // Find the earlier frames inside the persistence one stage ahead, because the tag compares and
  // the OR of their hits do not fit one cycle before the ring write
  always_ff @(posedge i_clk) begin
    for (int age = 1; age < HIT_HISTORY; age++) begin
      frame_t                 earlier;
      logic   [PERSIST_W-1:0] slot;
      earlier = r1_frame_r - FRAME_W'(age);
      slot = earlier[PERSIST_W-1:0];
      r2_recent_r[age] <= (PERSIST_W'(age) <= r1_persist_r) && hist_valid_r[slot]
          && (hist_frame_r[slot] == earlier);
    end
  end

  // Add the hits of those frames
  always_comb begin
    persistent = r2_hit_r;
    for (int age = 1; age < HIT_HISTORY; age++) begin
      logic [PERSIST_W-1:0] slot;
      slot = r2_frame_r[PERSIST_W-1:0] - PERSIST_W'(age);
      if (r2_recent_r[age]) begin
        persistent = persistent | hist_hit_r[slot];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_valid_r <= '0;
    end else if (r2_valid_r) begin
      hist_valid_r[r2_frame_r[PERSIST_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r2_valid_r) begin
      hist_frame_r[r2_frame_r[PERSIST_W-1:0]] <= r2_frame_r;
      hist_hit_r[r2_frame_r[PERSIST_W-1:0]]   <= r2_hit_r;
    end
  end

  // Schedule the lookup of the evaluated frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= '0;
    end else begin
      lookup_valid_r <= {lookup_valid_r[LOOKUP_DELAY-2:0], i_rel_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_slot_r[0] <= RING_W'(i_rel_frame - FRAME_W'(EVAL_OFFSET));
    for (int stage = 1; stage < LOOKUP_DELAY; stage++) begin
      lookup_slot_r[stage] <= lookup_slot_r[stage-1];
    end
  end

  assign ring_read  = lookup_valid_r[LOOKUP_DELAY-1];
  assign ring_raddr = lookup_slot_r[LOOKUP_DELAY-1];

  // Store the persistent hits of each released frame
  // Clusters come only for released frames, at their fixed time after the release, so every
  // lookup finds its own entry, which an assertion checks against a copy of the frame numbers
  // kept in simulation only. The entry holds until the next lookup returns, which serves the
  // bottom half too.
  tct_ram_1r1w #(
      .DEPTH(RING_FRAMES),
      .WIDTH(NUM_TILES)
  ) u_ring (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (r2_valid_r),
      .i_waddr(r2_frame_r[RING_W-1:0]),
      .i_wdata(persistent),
      .i_re   (ring_read),
      .i_raddr(ring_raddr),
      .o_rdata(ring_tiles)
  );

  // Write the shadow tables
  assign match_index  = i_tbl_addr - TBL_HODO_MATCH_BASE;
  assign range_index  = i_tbl_addr - TBL_HODO_RANGE_BASE;
  assign match_rindex = i_tbl_raddr - TBL_HODO_MATCH_BASE;
  assign range_rindex = i_tbl_raddr - TBL_HODO_RANGE_BASE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      match_shadow_r <= '0;
      range_shadow_r <= '0;
    end else if (i_tbl_we) begin
      for (int entry = 0; entry < MATCH_ENTRIES; entry++) begin
        if (match_index == TBL_INDEX_W'(entry)) begin
          match_shadow_r[entry] <= i_tbl_wdata[TILES-1:0];
        end
      end
      for (int entry = 0; entry < RANGE_ENTRIES; entry++) begin
        if (range_index == TBL_INDEX_W'(entry)) begin
          range_shadow_r[entry].xmin <= i_tbl_wdata[XMIN_LSB+:COL_W];
          range_shadow_r[entry].xmax <= i_tbl_wdata[XMAX_LSB+:COL_W];
        end
      end
    end
  end

  // Read the shadow tables, 0 outside them
  always_comb begin
    tbl_rdata_nxt = '0;
    for (int entry = 0; entry < MATCH_ENTRIES; entry++) begin
      if (match_rindex == TBL_INDEX_W'(entry)) begin
        tbl_rdata_nxt = APB_DATA_W'(match_shadow_r[entry]);
      end
    end
    for (int entry = 0; entry < RANGE_ENTRIES; entry++) begin
      if (range_rindex == TBL_INDEX_W'(entry)) begin
        tbl_rdata_nxt[XMIN_LSB+:COL_W] = range_shadow_r[entry].xmin;
        tbl_rdata_nxt[XMAX_LSB+:COL_W] = range_shadow_r[entry].xmax;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rdata <= '0;
    end else begin
      o_tbl_rdata <= tbl_rdata_nxt;
    end
  end

  // Switch the tables at the clusters of the first frame at or after C
  // The tables are read one cycle after the clusters arrive, so the copy made at this edge serves
  // the first switched frame and the frame before it still sees the old tables.
  assign tbl_switch = i_valid && i_commit_pending && !tbl_switched_r && frame_reached(
      i_frame, i_commit_frame
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_switched_r <= 1'b0;
      match_active_r <= '0;
      range_active_r <= '0;
    end else begin
      if (!i_commit_pending) begin
        tbl_switched_r <= 1'b0;
      end else begin
        tbl_switched_r <= tbl_switched_r || tbl_switch;
      end
      if (tbl_switch) begin
        match_active_r <= match_shadow_r;
        range_active_r <= range_shadow_r;
      end
    end
  end

  // Stage 1, look up the frame and convert the columns
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r         <= 1'b0;
      c1_cluster_valid_r <= '0;
    end else begin
      c1_valid_r         <= i_valid;
      c1_cluster_valid_r <= i_valid ? i_cluster_valid : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    c1_frame_r   <= i_frame;
    c1_top_r     <= i_top;
    c1_cluster_r <= i_cluster;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      c1_x_r[slot] <= col_to_x(i_cluster[slot].col);
    end
  end

  // Stage 2, pick the half and form the tile pairs and X ranges
  always_comb begin
    if (c1_top_r) begin
      layer1 = ring_tiles[2*TILES+:TILES];
      layer2 = ring_tiles[3*TILES+:TILES];
      for (int tile = 0; tile < TILES; tile++) begin
        match_row[tile] = match_active_r[TILES+tile];
        range1[tile]    = range_active_r[2*TILES+tile];
        range2[tile]    = range_active_r[3*TILES+tile];
      end
    end else begin
      layer1 = ring_tiles[0+:TILES];
      layer2 = ring_tiles[TILES+:TILES];
      for (int tile = 0; tile < TILES; tile++) begin
        match_row[tile] = match_active_r[tile];
        range1[tile]    = range_active_r[tile];
        range2[tile]    = range_active_r[TILES+tile];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r         <= 1'b0;
      c2_cluster_valid_r <= '0;
    end else begin
      c2_valid_r         <= c1_valid_r;
      c2_cluster_valid_r <= c1_cluster_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c2_frame_r   <= c1_frame_r;
    c2_top_r     <= c1_top_r;
    c2_cluster_r <= c1_cluster_r;
    c2_layer_r   <= {|layer2, |layer1};
    for (int first = 0; first < TILES; first++) begin
      c2_pair_r[first] <= (layer1[first] ? layer2 : '0) & match_row[first];
    end
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      for (int tile = 0; tile < TILES; tile++) begin
        c2_in1_r[slot][tile] <= ($signed(
            c1_x_r[slot]
        ) >= $signed(
            range1[tile].xmin
        )) && ($signed(
            c1_x_r[slot]
        ) <= $signed(
            range1[tile].xmax
        ));
        c2_in2_r[slot][tile] <= ($signed(
            c1_x_r[slot]
        ) >= $signed(
            range2[tile].xmin
        )) && ($signed(
            c1_x_r[slot]
        ) <= $signed(
            range2[tile].xmax
        ));
      end
    end
  end

  // Stage 3, reduce to the four flags
  always_comb begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      logic x_matched;
      x_matched = 1'b0;
      for (int first = 0; first < TILES; first++) begin
        x_matched = x_matched || (c2_in1_r[slot][first] && ((c2_pair_r[first] & c2_in2_r[slot]) != '0));
      end
      flags[slot].l1    = c2_cluster_valid_r[slot] && c2_layer_r[0];
      flags[slot].l2    = c2_cluster_valid_r[slot] && c2_layer_r[1];
      flags[slot].l1l2  = c2_cluster_valid_r[slot] && (c2_pair_r != '0);
      flags[slot].l1l2x = c2_cluster_valid_r[slot] && x_matched;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid         <= 1'b0;
      o_cluster_valid <= '0;
      o_flags         <= '0;
      o_layer         <= '0;
    end else begin
      o_valid         <= c2_valid_r;
      o_cluster_valid <= c2_cluster_valid_r;
      o_flags         <= flags;
      o_layer         <= c2_valid_r ? c2_layer_r : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    o_frame   <= c2_frame_r;
    o_top     <= c2_top_r;
    o_cluster <= c2_cluster_r;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  default disable iff ($sampled(
      !i_rst_n
  ));

  // Inputs
  a_release_once_per_frame :
  assert property (i_rel_valid |=> !i_rel_valid);

  a_bottom_follows_top :
  assert property (i_valid && i_top |=> i_valid && !i_top && (i_frame == $past(i_frame)));

  a_top_first :
  assert property (i_valid && !i_top |-> $past(i_valid && i_top));

  a_table_write_idle :
  assert property (i_tbl_we |-> !i_commit_pending);

  // Every cluster frame was released, is still in the ring and was looked up in time
  frame_t ring_frame_r[RING_FRAMES];
  logic lookup_issued_r;
  logic lookup_wait_r;
  frame_t lookup_issued_frame_r;
  frame_t lookup_wait_frame_r;
  frame_t ring_read_frame_r;

  always_ff @(posedge i_clk) begin
    if (r2_valid_r) begin
      ring_frame_r[r2_frame_r[RING_W-1:0]] <= r2_frame_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_issued_r <= 1'b0;
      lookup_wait_r   <= 1'b0;
    end else begin
      lookup_issued_r <= ring_read;
      lookup_wait_r   <= lookup_issued_r;
    end
    lookup_issued_frame_r <= ring_frame_r[ring_raddr];
    lookup_wait_frame_r   <= lookup_issued_frame_r;
    if (lookup_wait_r) begin
      ring_read_frame_r <= lookup_wait_frame_r;
    end
  end

  a_ring_frame :
  assert property (c1_valid_r |-> ring_read_frame_r == c1_frame_r);

  // Outputs
  a_fixed_latency :
  assert property (i_valid |-> ##HODO_LATENCY o_valid && (o_frame == $past(
      i_frame, HODO_LATENCY
  )) && (o_top == $past(
      i_top, HODO_LATENCY
  )));

  a_flags_valid_only :
  assert property (o_flags != '0 |-> o_valid);

  for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_flag_check
    a_flags_nested :
    assert property (o_flags[slot].l1l2x |-> o_flags[slot].l1l2);

    a_pair_needs_layers :
    assert property (o_flags[slot].l1l2 |-> o_flags[slot].l1 && o_flags[slot].l2);

    a_flags_of_valid_cluster :
    assert property (!o_cluster_valid[slot] |-> o_flags[slot] == '0);
  end

  a_outputs_known :
  assert property (!$isunknown({o_valid, o_cluster_valid, o_flags, o_layer, o_tbl_rdata}));
`endif

endmodule
